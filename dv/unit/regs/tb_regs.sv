// =============================================================================
// tb_regs.sv
// Self-checking unit testbench for shm_regs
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

// The descriptor list is filled by the stimulus and updated by the
// result and record checkers, each process writing its own fields.
/* verilator lint_off MULTIDRIVENPROC */

module tb_regs;
  import shm_pkg::*;

  parameter int BUILD = 0;

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int NE = CFG.num_engines;
  localparam int unsigned Watchdog = 1_000_000;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [31:0] ID = 32'h000;
  localparam logic [31:0] BUILD_REG = 32'h004;
  localparam logic [31:0] CTRL = 32'h008;
  localparam logic [31:0] STATUS = 32'h00C;
  localparam logic [31:0] IRQ_STATUS = 32'h010;
  localparam logic [31:0] IRQ_ENABLE = 32'h014;
  localparam logic [31:0] COAL_COUNT = 32'h018;
  localparam logic [31:0] COAL_TIMER = 32'h01C;
  localparam logic [31:0] ERR_STATUS = 32'h020;
  localparam logic [31:0] ERR_ADDR = 32'h024;
  localparam logic [31:0] VERSION = 32'h028;
  localparam logic [31:0] CPL_BASE = 32'h200;
  localparam logic [31:0] CPL_SIZE = 32'h204;
  localparam logic [31:0] CPL_PROD = 32'h208;
  localparam logic [31:0] CPL_CONS = 32'h20C;
  localparam logic [31:0] CPL_CTRL = 32'h210;
  localparam logic [31:0] CPL_STAT = 32'h214;

  function automatic logic [31:0] ring_reg(int r, int offset);
    return 32'h100 + 32'(r) * 32'h20 + 32'(offset);
  endfunction

  localparam int RING_BASE = 'h00;
  localparam int RING_SIZE = 'h04;
  localparam int RING_PROD = 'h08;
  localparam int RING_CONS = 'h0C;
  localparam int RING_CTRL = 'h10;
  localparam int RING_STAT = 'h14;

  function automatic logic [31:0] eng_reg(int e, int offset);
    return 32'h300 + 32'(e) * 32'h10 + 32'(offset);
  endfunction

  localparam int ENG_MOVED = 'h0C;

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================

  logic                       clk;
  logic                       rst_ni;
  int unsigned                cyc;

  shm_lite_req_t              lite_req;
  shm_lite_rsp_t              lite_rsp;
  logic                       irq;

  logic                       desc_req_valid;
  logic                       desc_req_ready;
  shm_dma_rd_req_t            desc_req;
  logic                       desc_rsp_valid;
  shm_dma_rd_rsp_t            desc_rsp;
  logic                       desc_cancel;
  logic            [7:0]      desc_cancel_tag;
  logic            [7:0]      desc_cancel_mask;
  logic                       desc_issued;
  logic            [7:0]      desc_issued_tag;

  logic                       cw_req_valid;
  logic                       cw_req_ready;
  shm_dma_wr_req_t            cw_req;
  logic                       cw_dat_valid;
  logic                       cw_dat_ready;
  shm_dma_wr_dat_t            cw_dat;
  logic                       cw_rsp_valid;
  shm_dma_wr_rsp_t            cw_rsp;

  logic                       set_valid;
  logic                       set_ready;
  shm_set_desc_t              set_desc;
  logic                       cpl_valid;
  logic                       cpl_ready;
  shm_cpl_req_t               cpl_req;

  logic                       pbch_valid;
  logic                       pbch_ready;
  shm_pbch_desc_t             pbch_desc;
  logic                       uci_valid;
  logic                       uci_ready;
  shm_uci_desc_t              uci_desc;
  logic                       enc_cpl_valid;
  logic                       enc_cpl_ready;
  shm_cpl_req_t               enc_cpl_req;

  logic            [3:0][1:0] ring_prio;
  logic            [3:0]      abort;
  logic            [3:0]      busy;

  shm_eng_status_t            eng_status       [NE];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  shm_regs #(
      .CFG(CFG)
  ) u_dut (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .lite_req_i           (lite_req),
      .lite_rsp_o           (lite_rsp),
      .irq_o                (irq),
      .desc_rd_req_valid_o  (desc_req_valid),
      .desc_rd_req_ready_i  (desc_req_ready),
      .desc_rd_req_o        (desc_req),
      .desc_rd_rsp_valid_i  (desc_rsp_valid),
      .desc_rd_rsp_i        (desc_rsp),
      .desc_rd_cancel_o     (desc_cancel),
      .desc_rd_cancel_tag_o (desc_cancel_tag),
      .desc_rd_cancel_mask_o(desc_cancel_mask),
      .desc_rd_issued_i     (desc_issued),
      .desc_rd_issued_tag_i (desc_issued_tag),
      .cpl_wr_req_valid_o   (cw_req_valid),
      .cpl_wr_req_ready_i   (cw_req_ready),
      .cpl_wr_req_o         (cw_req),
      .cpl_wr_dat_valid_o   (cw_dat_valid),
      .cpl_wr_dat_ready_i   (cw_dat_ready),
      .cpl_wr_dat_o         (cw_dat),
      .cpl_wr_rsp_valid_i   (cw_rsp_valid),
      .cpl_wr_rsp_i         (cw_rsp),
      .set_valid_o          (set_valid),
      .set_ready_i          (set_ready),
      .set_o                (set_desc),
      .cpl_valid_i          (cpl_valid),
      .cpl_ready_o          (cpl_ready),
      .cpl_i                (cpl_req),
      .pbch_valid_o         (pbch_valid),
      .pbch_ready_i         (pbch_ready),
      .pbch_o               (pbch_desc),
      .uci_valid_o          (uci_valid),
      .uci_ready_i          (uci_ready),
      .uci_o                (uci_desc),
      .enc_cpl_valid_i      (enc_cpl_valid),
      .enc_cpl_ready_o      (enc_cpl_ready),
      .enc_cpl_i            (enc_cpl_req),
      .ring_prio_o          (ring_prio),
      .abort_o              (abort),
      .busy_i               (busy),
      .eng_status_i         (eng_status)
  );

  // ===========================================================================
  // Errors and watchdog
  // ===========================================================================

  int errors;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cyc, msg);
  endfunction

  function automatic void check_eq(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) begin
      fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endfunction

  initial begin
    wait (cyc == Watchdog);
    $display("FAIL watchdog expired after %0d cycles", Watchdog);
    $fatal(1, "watchdog");
  end

  // ===========================================================================
  // Memory
  // ===========================================================================

  logic [7:0] mem[int unsigned];

  function automatic void mem_wr32(int unsigned addr, logic [31:0] data);
    for (int b = 0; b < 4; b++) mem[addr+b] = data[8*b+:8];
  endfunction

  function automatic logic [127:0] mem_rd128(int unsigned addr);
    logic [127:0] d;
    for (int b = 0; b < 16; b++) d[8*b+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'h00;
    return d;
  endfunction

  // ===========================================================================
  // Descriptors and scoreboard state
  // ===========================================================================

  typedef struct {
    int           ring;
    int unsigned  idx;
    logic [7:0]   typ;
    logic [31:0]  cookie;
    logic [31:0]  word[16];
    bit           armed;
    bit           job_ok;
    bit           dispatched;
    bit           has_result;
    shm_cpl_req_t result;
    int unsigned  fence_snap[3];
    int unsigned  addr;
    // edges at which the DUT sampled the last read beat and the result
    int           read_edge;
    bit           read_err;
    int           result_edge;
    // covered by an abort, and the edge at which that abort took effect
    bit           covered;
    int           abort_edge;
    // reads made before this restart of the ring were discarded by the DUT
    int unsigned  min_gen;
  } desc_t;

  // descriptors are referred to by their position in this table
  desc_t              descs               [$];

  int                 posted              [4]            [$];
  int                 by_addr             [int unsigned];
  int unsigned        posted_total        [4];
  int unsigned        completed           [4];
  int unsigned        committed_total;
  int unsigned        cons_written;
  int unsigned        ring_base           [4];
  int unsigned        ring_log            [4];
  int unsigned        cpl_base;
  int unsigned        cpl_log;
  int unsigned        cpl_err_seen;
  int unsigned        cpl_err_addr;
  int                 desc_err_ring_q     [$];
  int unsigned        fetch_count         [4];
  int                 fetch_log           [$];
  int unsigned        commit_cycle;
  int unsigned        fetch_cycle;
  int unsigned        records_checked;
  int unsigned        fetch_total;
  int unsigned        desc_err_total;
  int unsigned        irq_rise;
  bit                 irq_last;
  int unsigned        cpl_dat_cycle;
  bit                 cpl_err_flag;
  int unsigned        prod_rung           [4];
  int unsigned        abort_limit         [4];
  logic        [31:0] ring_ctrl_shadow    [4];
  int unsigned        aborted_records;
  int unsigned        restart_gen         [4];
  int unsigned        aborted_with_cookie;
  int unsigned        aborts_done;

  // ===========================================================================
  // Descriptor read client model
  // ===========================================================================

  // The model keeps the DMA's timing. A request taken in cycle t can be issued
  // from cycle t + 2, only into an empty AR register, and its ARVALID rises in
  // the cycle after the issue. A cancel drops every matching request that is
  // not yet issued, including the one on the port, which it takes.
  int                 desc_ready_pct = 80;
  int                 desc_lat_min = 2;
  int                 desc_lat_max = 20;
  bit                 desc_gaps = 1'b1;
  int                 desc_wait_pct = 30;
  int                 desc_wait_max = 4;
  int                 ar_stall_pct = 30;
  int                 ar_stall_max = 3;

  // fixed timing of the directed stop test, unused while negative
  int                 port_hold_fix = -1;
  int                 desc_wait_fix = -1;
  int                 ar_stall_fix = -1;

  typedef struct {
    logic [31:0] addr;
    logic [7:0] tag;
    int unsigned due;
    int unsigned gen;
    int unsigned from;
  } rd_t;

  // taken and not issued, issued in this cycle, raised on AR, accepted
  rd_t               pend_q          [$];
  rd_t               plan;
  rd_t               ar_cur;
  bit                ar_busy;
  int                ar_left;
  rd_t               rd_q            [$];
  rd_t               rd_cur;
  bit                rd_busy;
  int                rd_beat;
  int                rd_err_beat;
  logic              desc_ready_q;
  logic              plan_valid_q;
  logic        [7:0] plan_tag_q;
  int                port_age;

  int unsigned       cancel_port;
  int unsigned       cancel_pend;
  int unsigned       cancel_plan;
  int unsigned       cancel_raised;
  int unsigned       ar_raised_total;

  // Stop bound: after a write that aborts a ring or clears an EN bit is
  // accepted in cycle A (the later of its AW and W handshakes), no request
  // of the ring may appear on the port and no AR of it may rise after cycle
  // A + 1, until a later write lifts every stop of the ring. Bit 0 of the
  // reason is the abort, bit 1 RING_CTRL.EN and bit 2 CTRL.EN.
  logic        [2:0] stop_why        [4];
  int                stop_edge       [4];
  bit                abort_over      [4];
  int unsigned       stop_accept;
  int unsigned       bound_checks;

  function automatic bit cancel_hit(logic [7:0] tag);
    return desc_cancel && ((tag ^ desc_cancel_tag) & desc_cancel_mask) == 8'h00;
  endfunction

  function automatic void check_bound(int r, int unsigned first, string what);
    bound_checks++;
    if (stop_why[r] != 0 && int'(first) > stop_edge[r]) begin
      fail($sformatf(
           "%s of ring %0d in cycle %0d, after its stop took effect (bound %0d, 0x%0h)",
           what,
           r,
           first,
           stop_edge[r],
           stop_why[r]
           ));
    end
  endfunction

  function automatic int draw(int fixed, int pct, int max);
    if (fixed >= 0) return fixed;
    return ($urandom_range(99) < pct) ? $urandom_range(max, 1) : 0;
  endfunction

  // written out, so that an event-driven simulator follows every operand
  assign desc_req_ready = desc_ready_q
      || (rst_ni && desc_cancel && ((desc_req.tag ^ desc_cancel_tag) & desc_cancel_mask) == 8'h00);
  assign desc_issued = plan_valid_q
      && !(desc_cancel && ((plan_tag_q ^ desc_cancel_tag) & desc_cancel_mask) == 8'h00);
  assign desc_issued_tag = plan_tag_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q.delete();
      rd_q.delete();
      ar_busy  = 1'b0;
      rd_busy  = 1'b0;
      port_age = 0;
      desc_ready_q   <= 1'b0;
      plan_valid_q   <= 1'b0;
      plan_tag_q     <= '0;
      desc_rsp_valid <= 1'b0;
      desc_rsp       <= '0;
    end else begin
      bit next_plan;

      // a cancel drops the requests that wait inside
      if (desc_cancel) begin
        if (ar_busy && cancel_hit(ar_cur.tag)) cancel_raised++;
        for (int i = pend_q.size() - 1; i >= 0; i--) begin
          if (cancel_hit(pend_q[i].tag)) begin
            pend_q.delete(i);
            cancel_pend++;
          end
        end
      end

      if (desc_req_valid && desc_req_ready) begin
        if (cancel_hit(desc_req.tag)) begin
          cancel_port++;
        end else begin
          rd_t t;
          int  ring;
          ring = int'(desc_req.tag[2:1]);
          check_eq("descriptor read length", 64'(desc_req.len), 64);
          check_eq("descriptor read alignment", 64'(desc_req.addr[5:0]), 0);
          t.addr = desc_req.addr;
          t.tag  = desc_req.tag;
          t.due  = 0;
          t.gen  = restart_gen[ring];
          t.from = cyc + 2 + 32'(draw(desc_wait_fix, desc_wait_pct, desc_wait_max));
          pend_q.push_back(t);
        end
      end

      // the interconnect takes the AR after its stall
      if (ar_busy) begin
        if (ar_left == 0) begin
          ar_cur.due = cyc + 32'($urandom_range(desc_lat_max, desc_lat_min));
          rd_q.push_back(ar_cur);
          ar_busy = 1'b0;
        end else begin
          ar_left--;
        end
      end

      // the issue of this cycle raises ARVALID in the next one
      if (plan_valid_q) begin
        if (cancel_hit(plan.tag)) begin
          cancel_plan++;
        end else begin
          int ring;
          ring    = int'(plan.tag[2:1]);
          ar_cur  = plan;
          ar_busy = 1'b1;
          ar_left = draw(ar_stall_fix, ar_stall_pct, ar_stall_max);
          check_bound(ring, cyc + 1, "descriptor AR");
          fetch_count[ring]++;
          fetch_log.push_back(ring);
          fetch_cycle = cyc + 1;
          fetch_total++;
          ar_raised_total++;
        end
      end

      next_plan = !ar_busy && pend_q.size() != 0 && pend_q[0].from <= cyc + 1;
      if (next_plan) plan = pend_q.pop_front();
      plan_valid_q <= next_plan;
      plan_tag_q   <= next_plan ? plan.tag : 8'h00;

      // The port takes a request after it has been shown for port_hold_fix
      // cycles, or at random, and only with room in the two stages.
      if (desc_req_valid && !desc_req_ready) port_age++;
      else port_age = 0;
      desc_ready_q <= (pend_q.size() + 32'(next_plan) < 2) &&
          ((port_hold_fix >= 0) ? port_age >= port_hold_fix : $urandom_range(
          99
      ) < desc_ready_pct);

      desc_rsp_valid <= 1'b0;
      if (!rd_busy && rd_q.size() != 0 && rd_q[0].due <= cyc) begin
        rd_cur = rd_q.pop_front();
        rd_busy = 1'b1;
        rd_beat = 0;
        rd_err_beat = 4;
        if (by_addr.exists(rd_cur.addr) && descs[by_addr[rd_cur.addr]].armed) begin
          rd_err_beat = $urandom_range(3);
        end
      end
      if (rd_busy && (!desc_gaps || $urandom_range(3) != 0)) begin
        desc_rsp_valid <= 1'b1;
        desc_rsp.data  <= mem_rd128(rd_cur.addr + 32'(16 * rd_beat));
        desc_rsp.tag   <= rd_cur.tag;
        desc_rsp.last  <= (rd_beat == 3);
        desc_rsp.err   <= (rd_beat >= rd_err_beat);
        rd_beat++;
        if (rd_beat == 4) begin
          rd_busy = 1'b0;
          if (by_addr.exists(
                  rd_cur.addr
              ) && rd_cur.gen >= descs[by_addr[rd_cur.addr]].min_gen) begin
            descs[by_addr[rd_cur.addr]].read_edge = int'(cyc) + 1;
            descs[by_addr[rd_cur.addr]].read_err  = (rd_err_beat < 4);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stop bound monitor
  // ===========================================================================

  bit                 lw_aw_seen;
  bit                 lw_w_seen;
  int unsigned        lw_aw_cyc;
  int unsigned        lw_w_cyc;
  logic        [11:0] lw_addr;
  logic        [31:0] lw_data;
  logic        [ 3:0] lw_strb;
  bit                 req_shown;

  function automatic void stop_ring(int r, int bit_index, int unsigned accept);
    if (stop_why[r] == 0) stop_edge[r] = int'(accept) + 1;
    stop_why[r][bit_index] = 1'b1;
  endfunction

  // A write is accepted once both of its handshakes are in, and takes effect
  // on the rings in the cycle after.
  function automatic void write_accepted(int unsigned accept);
    logic [31:0] a;
    a = {20'h0, lw_addr[11:2], 2'b00};
    if (a == CTRL && lw_strb[0]) begin
      for (int r = 0; r < 4; r++) begin
        if (!lw_data[0]) stop_ring(r, 2, accept);
        else stop_why[r][2] = 1'b0;
      end
      if (!lw_data[0]) stop_accept = accept;
    end
    for (int r = 0; r < 4; r++) begin
      if (a == ring_reg(r, RING_CTRL) && lw_strb[0]) begin
        if (!lw_data[0]) begin
          stop_ring(r, 1, accept);
          stop_accept = accept;
        end else begin
          stop_why[r][1] = 1'b0;
        end
      end
      if (a == ring_reg(r, RING_CTRL) && lw_strb[1] && lw_data[8]) begin
        stop_ring(r, 0, accept);
        stop_accept = accept;
      end
      if (a == ring_reg(r, RING_STAT) && lw_strb[0] && lw_data[0] && abort_over[r]) begin
        stop_why[r][0] = 1'b0;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      lw_aw_seen = 1'b0;
      lw_w_seen  = 1'b0;
      req_shown  = 1'b0;
      for (int r = 0; r < 4; r++) stop_why[r] = '0;
    end else begin
      if (lite_req.aw_valid && lite_rsp.aw_ready) begin
        lw_aw_seen = 1'b1;
        lw_aw_cyc  = cyc;
        lw_addr    = lite_req.aw.addr[11:0];
      end
      if (lite_req.w_valid && lite_rsp.w_ready) begin
        lw_w_seen = 1'b1;
        lw_w_cyc  = cyc;
        lw_data   = lite_req.w.data;
        lw_strb   = lite_req.w.strb;
      end
      if (lw_aw_seen && lw_w_seen) begin
        write_accepted((lw_aw_cyc > lw_w_cyc) ? lw_aw_cyc : lw_w_cyc);
        lw_aw_seen = 1'b0;
        lw_w_seen  = 1'b0;
      end

      // a new request on the port comes from a fetch decision one cycle earlier
      if (desc_req_valid && !req_shown) begin
        check_bound(int'(desc_req.tag[2:1]), cyc, "descriptor request");
      end
      req_shown = desc_req_valid && !desc_req_ready;
    end
  end

  // ===========================================================================
  // Completion write client model and scoreboard
  // ===========================================================================

  int cw_ready_pct = 80;
  int cw_lat_min = 1;
  int cw_lat_max = 12;
  int cw_err_pct = 0;
  bit cw_err_next = 1'b0;
  bit cw_req_hold = 1'b0;
  bit cw_dat_hold = 1'b0;

  // cycles of the write responses with OKAY, and of each new record request
  int unsigned commit_log[$];
  int unsigned cw_req_log[$];
  bit          cw_req_last;

  typedef struct {
    logic [31:0]  addr;
    logic [7:0]   tag;
    logic [127:0] data;
    int unsigned  due;
  } wr_t;

  wr_t          cw_addr_q       [$];
  bit           rewrite_pending;
  logic [127:0] rewrite_data;
  wr_t          cw_rsp_q        [$];

  // status of a descriptor that completes on its own, without an abort
  function automatic logic [7:0] natural_status(desc_t x);
    if (x.typ == SHM_DESC_NOP) return SHM_ST_OK;
    if (x.typ == SHM_DESC_FENCE && x.ring == 3) return SHM_ST_OK;
    if (x.job_ok) return x.result.status;
    return SHM_ST_PARAM_ERR;
  endfunction

  function automatic void check_record(logic [31:0] addr, logic [127:0] d);
    int                 ring;
    int unsigned        idx;
    int unsigned        cap;
    desc_t              x;
    int                 xi;
    logic        [ 7:0] status;
    logic        [15:0] count;
    logic        [15:0] skipped;
    logic        [ 7:0] fail_idx;
    bit                 cookie_valid;
    bit                 own;

    cap = 1 << cpl_log;
    check_eq("record address", 64'(addr), 64'(32'(cpl_base + 16 * (committed_total & (cap - 1)))));
    check_eq("record phase", 64'(d[63]), 64'(32'(~((committed_total >> cpl_log) & 1) & 1)));
    check_eq("record reserved bits", 64'({d[61:50], d[79:72], d[127:120]}), 0);

    ring = int'(d[49:48]);
    idx  = 32'(d[47:32]);
    if (posted[ring].size() == 0) begin
      fail($sformatf("record for ring %0d index %0d with nothing posted", ring, idx));
      return;
    end
    xi = posted[ring].pop_front();
    x  = descs[xi];
    check_eq($sformatf("ring %0d record index", ring), 64'(idx), 64'(x.idx[15:0]));

    cookie_valid = 1'b1;
    count        = '0;
    skipped      = '0;
    fail_idx     = 8'hFF;
    own          = 1'b1;

    // Under an abort a job keeps its own status only if its result was taken
    // by the edge at which the abort took effect. Descriptors that complete
    // without a unit may go either way, depending on when the slot reached
    // the head, so both outcomes are accepted for them.
    if (x.covered && x.abort_edge >= 0) begin
      bit read_in_time;
      read_in_time = (x.read_edge >= 0) && (x.read_edge <= x.abort_edge);
      if (x.job_ok && !x.armed) begin
        own = x.has_result && (x.result_edge <= x.abort_edge);
      end else if (x.armed) begin
        own = read_in_time && (d[71:64] == SHM_ST_DESC_ERR);
      end else begin
        own = read_in_time && (d[71:64] != SHM_ST_ABORTED);
      end
      // The DMA hands the last beat of a descriptor to the ring three cycles
      // after it is taken on the bus, and the ABORT write reaches the ring one
      // cycle after it is accepted. A last beat up to one cycle after the
      // abort took effect was taken on the bus before the write, and one two
      // cycles after it in the cycle of the write, where the cookie is free.
      if (!own) begin
        bit read_before;
        bit read_with;
        read_before  = (x.read_edge >= 0) && (x.read_edge <= x.abort_edge + 1);
        read_with    = (x.read_edge == x.abort_edge + 2);
        status       = SHM_ST_ABORTED;
        cookie_valid = (read_before || (read_with && d[62])) && !x.read_err;
        if (x.armed) descs[xi].armed = 1'b0;
        aborted_records++;
        if (cookie_valid) aborted_with_cookie++;
      end
    end

    if (!own) begin
      // already set above
    end else if (x.armed) begin
      status          = SHM_ST_DESC_ERR;
      cookie_valid    = 1'b0;
      descs[xi].armed = 1'b0;
      desc_err_ring_q.push_back(ring);
      desc_err_total++;
      // reads of later descriptors were discarded and are made again
      foreach (posted[ring][i]) begin
        descs[posted[ring][i]].read_edge = -1;
        descs[posted[ring][i]].min_gen   = restart_gen[ring] + 1;
      end
    end else begin
      status = natural_status(x);
      if (x.job_ok) begin
        if (!x.has_result) begin
          fail($sformatf("ring %0d job %0d completed before its result", ring, x.idx));
        end
        count    = x.result.count;
        skipped  = x.result.skipped;
        fail_idx = x.result.fail_idx;
      end
      if (x.typ == SHM_DESC_FENCE && ring == 3) begin
        for (int k = 0; k < 3; k++) begin
          if (completed[k] < x.fence_snap[k]) begin
            fail($sformatf(
                 "FENCE %0d done with ring %0d at %0d of %0d",
                 x.idx,
                 k,
                 completed[k],
                 x.fence_snap[k]
                 ));
          end
        end
      end
    end

    check_eq($sformatf("ring %0d index %0d status", ring, idx), 64'(d[71:64]), 64'(status));
    check_eq($sformatf("ring %0d index %0d cookie valid", ring, idx), 64'(d[62]),
             64'(cookie_valid));
    check_eq($sformatf("ring %0d index %0d cookie", ring, idx), 64'(d[31:0]),
             cookie_valid ? 64'(x.cookie) : 0);
    check_eq($sformatf("ring %0d index %0d count", ring, idx), 64'(d[95:80]), 64'(count));
    check_eq($sformatf("ring %0d index %0d skipped", ring, idx), 64'(d[111:96]), 64'(skipped));
    check_eq($sformatf("ring %0d index %0d failing index", ring, idx), 64'(d[119:112]),
             64'(fail_idx));
    completed[ring]++;
    committed_total++;
    records_checked++;
  endfunction

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_addr_q.delete();
      cw_rsp_q.delete();
      rewrite_pending = 1'b0;
      cw_req_last     = 1'b0;
      cw_req_ready <= 1'b0;
      cw_dat_ready <= 1'b0;
      cw_rsp_valid <= 1'b0;
      cw_rsp       <= '0;
    end else begin
      if (cw_req_valid && !cw_req_last) cw_req_log.push_back(cyc);
      cw_req_last = cw_req_valid && !cw_req_ready;
      if (cw_req_valid && cw_req_ready) begin
        wr_t t;
        int unsigned cap;
        cap = 1 << cpl_log;
        check_eq("completion write length", 64'(cw_req.len), 16);
        if (committed_total - cons_written >= cap) begin
          fail($sformatf(
               "completion write into a full ring: prod %0d cons %0d", committed_total, cons_written
               ));
        end
        t.addr = cw_req.addr;
        t.tag  = cw_req.tag;
        cw_addr_q.push_back(t);
      end
      if (cw_dat_valid && cw_dat_ready) begin
        wr_t t;
        if (cw_addr_q.size() == 0) begin
          fail("completion data before its request");
        end else begin
          t = cw_addr_q.pop_front();
          check_eq("completion data last", 64'(cw_dat.last), 1);
          t.data = cw_dat.data;
          t.due  = cyc + 32'($urandom_range(cw_lat_max, cw_lat_min));
          cw_rsp_q.push_back(t);
          cpl_dat_cycle = cyc;
        end
      end
      cw_req_ready <= !cw_req_hold && ($urandom_range(99) < cw_ready_pct);
      cw_dat_ready <= !cw_dat_hold && ($urandom_range(99) < cw_ready_pct);

      cw_rsp_valid <= 1'b0;
      if (cw_rsp_q.size() != 0 && cw_rsp_q[0].due <= cyc + 1) begin
        wr_t t;
        bit  err;
        t = cw_rsp_q.pop_front();
        err = cw_err_next || ($urandom_range(99) < cw_err_pct);
        cw_err_next = 1'b0;
        cw_rsp_valid <= 1'b1;
        cw_rsp.tag   <= t.tag;
        cw_rsp.err   <= err;
        // the DUT takes the response at the next edge
        if (err) begin
          rewrite_pending = 1'b1;
          rewrite_data    = t.data;
          cpl_err_seen++;
          cpl_err_addr = t.addr;
          cpl_err_flag = 1'b1;
        end else begin
          // the failed record goes out again before any other
          if (rewrite_pending) begin
            check_eq("rewritten record, low half", t.data[63:0], rewrite_data[63:0]);
            check_eq("rewritten record, high half", t.data[127:64], rewrite_data[127:64]);
            rewrite_pending = 1'b0;
          end
          for (int b = 0; b < 16; b++) mem[t.addr+b] = t.data[8*b+:8];
          check_record(t.addr, t.data);
          commit_cycle = cyc + 1;
          commit_log.push_back(commit_cycle);
        end
      end
    end
  end

  // ===========================================================================
  // Search unit and encoder models
  // ===========================================================================

  // Search sets and PBCH jobs return on one port, encode jobs on the other.
  int set_ready_pct = 70;
  bit set_hold = 1'b0;
  int pbch_ready_pct = 70;
  bit pbch_hold = 1'b0;
  int uci_ready_pct = 70;
  bit uci_hold = 1'b0;
  int search_lat_min = 1;
  int search_lat_max = 40;
  int enc_lat_min = 1;
  int enc_lat_max = 40;
  bit same_cycle_mode = 1'b0;
  int late_pct = 0;
  int unsigned same_cycle_results;
  int unsigned late_results;
  int unsigned pbch_take_cyc;
  logic [3:0] busy_force = '0;

  typedef struct {
    shm_job_id_t job;
    int          x;
    int unsigned due;
  } job_t;

  job_t dec_q[$];
  job_t enc_q[$];
  // second results for jobs that already have one, to be dropped by the DUT
  shm_cpl_req_t dup_dec_q[$];
  shm_cpl_req_t dup_enc_q[$];

  function automatic int next_job(int r);
    foreach (posted[r][i]) begin
      if (descs[posted[r][i]].job_ok && !descs[posted[r][i]].armed &&
          !descs[posted[r][i]].dispatched) begin
        return posted[r][i];
      end
    end
    return -1;
  endfunction

  function automatic void check_set(desc_t x, shm_set_desc_t s);
    check_eq("set ring", 64'(s.job.ring), 0);
    check_eq("set candidate address", 64'(s.cand_addr), 64'(x.word[2]));
    check_eq("set candidate count", 64'(s.cand_count), 64'(x.word[3][7:0]));
    check_eq("set list", 64'(s.list_log), 64'(x.word[3][9:8]));
    check_eq("set early exit disable", 64'(s.ee_dis), 64'(x.word[3][12]));
    check_eq("set fast decoding disable", 64'(s.fast_dis), 64'(x.word[3][13]));
    check_eq("set metric limit", 64'(s.metric_limit), 64'(x.word[3][31:16]));
    check_eq("set hit address", 64'(s.hit_addr), 64'(x.word[4]));
    check_eq("set hit capacity", 64'(s.hit_cap), 64'(x.word[5][15:0]));
    check_eq("set sizes", 64'(s.size_a), 64'(x.word[6]));
    for (int i = 0; i < 4; i++) begin
      check_eq("set size enable", 64'(s.size_en[i]), 64'(x.word[6][8*i+:8] != 0));
    end
    check_eq("set RNTI enable", 64'(s.rnti_en), 64'(x.word[7][3:0]));
    check_eq("set RNTIs", 64'(s.rnti), {x.word[9], x.word[8]});
  endfunction

  function automatic void check_pbch(desc_t x, shm_pbch_desc_t p);
    check_eq("PBCH ring", 64'(p.job.ring), 1);
    check_eq("PBCH LLR address", 64'(p.llr_addr), 64'(x.word[2]));
    check_eq("PBCH list", 64'(p.list_log), 64'(x.word[3][9:8]));
    check_eq("PBCH early exit disable", 64'(p.ee_dis), 64'(x.word[3][12]));
    check_eq("PBCH fast decoding disable", 64'(p.fast_dis), 64'(x.word[3][13]));
    check_eq("PBCH metric limit", 64'(p.metric_limit), 64'(x.word[3][31:16]));
    check_eq("PBCH cell identity", 64'(p.cell_id), 64'(x.word[5] % 1024));
    check_eq("PBCH L_max of 64", 64'(p.lmax64), 64'(x.word[5][23:16] == 64));
    check_eq("PBCH result address", 64'(p.result_addr), 64'(x.word[6]));
  endfunction

  function automatic void check_uci(desc_t x, shm_uci_desc_t u);
    check_eq("UCI ring", 64'(u.job.ring), 2);
    check_eq("UCI payload address", 64'(u.payload_addr), 64'(x.word[2]));
    check_eq("UCI A", 64'(u.a), 64'(x.word[3] % 2048));
    check_eq("UCI E", 64'(u.e), 64'(x.word[4] % 16384));
    check_eq("UCI output address", 64'(u.out_addr), 64'(x.word[5]));
  endfunction

  function automatic job_t take_job(int r, shm_job_id_t id, int lat_min, int lat_max);
    job_t j;
    j.x   = next_job(r);
    j.job = id;
    j.due = cyc + 32'($urandom_range(lat_max, lat_min));
    if (j.x < 0) begin
      fail($sformatf("ring %0d job with no valid descriptor posted", r));
    end else begin
      descs[j.x].dispatched = 1'b1;
    end
    return j;
  endfunction

  function automatic shm_cpl_req_t make_result(job_t j);
    shm_cpl_req_t c;
    int           r;
    r = int'(j.job.ring);
    c.job = j.job;
    if (r == 0) begin
      c.status = shm_status_e'(($urandom_range(3) == 0) ? SHM_ST_OVERFLOW : SHM_ST_OK);
      c.count = 16'($urandom_range(200));
      c.skipped = 16'($urandom_range(64));
      c.fail_idx = 8'($urandom_range(255));
    end else begin
      c.status = shm_status_e'(($urandom_range(4) == 0) ? SHM_ST_READ_ERR :
                               ($urandom_range(4) == 0) ? SHM_ST_WRITE_ERR : SHM_ST_OK);
      c.count = (r == 1 && c.status == SHM_ST_OK) ? 16'($urandom_range(1)) : 16'd0;
      c.skipped = '0;
      c.fail_idx = 8'hFF;
    end
    return c;
  endfunction

  // a job of an aborted ring is dropped, or with late_pct its result is sent anyway
  function automatic bit drop_job(ref job_t q[$], output job_t j);
    foreach (q[i]) begin
      if (abort[q[i].job.ring] && $urandom_range(3) == 0) begin
        j = q[i];
        q.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q.delete();
      enc_q.delete();
      dup_dec_q.delete();
      dup_enc_q.delete();
      set_ready     <= 1'b0;
      pbch_ready    <= 1'b0;
      uci_ready     <= 1'b0;
      cpl_valid     <= 1'b0;
      cpl_req       <= '0;
      enc_cpl_valid <= 1'b0;
      enc_cpl_req   <= '0;
      busy          <= '0;
    end else begin
      job_t       j;
      bit         dec_due;
      bit         enc_due;
      logic [3:0] held;

      if (set_valid && set_ready) begin
        j = take_job(0, set_desc.job, search_lat_min, search_lat_max);
        if (j.x >= 0) check_set(descs[j.x], set_desc);
        dec_q.push_back(j);
      end
      if (pbch_valid && pbch_ready) begin
        pbch_take_cyc = cyc;
        j = take_job(1, pbch_desc.job, search_lat_min, search_lat_max);
        if (j.x >= 0) check_pbch(descs[j.x], pbch_desc);
        dec_q.push_back(j);
      end
      if (uci_valid && uci_ready) begin
        j = take_job(2, uci_desc.job, enc_lat_min, enc_lat_max);
        if (j.x >= 0) check_uci(descs[j.x], uci_desc);
        enc_q.push_back(j);
      end
      for (int r = 0; r < 3; r++) begin
        if (abort[r] && (r == 0 ? set_valid : r == 1 ? pbch_valid : uci_valid)) begin
          fail($sformatf("ring %0d offers a job during its abort", r));
        end
      end
      set_ready     <= !set_hold && ($urandom_range(99) < set_ready_pct);
      pbch_ready    <= !pbch_hold && ($urandom_range(99) < pbch_ready_pct);
      uci_ready     <= !uci_hold && ($urandom_range(99) < uci_ready_pct);

      // results, in order per port; an aborted ring's jobs are dropped instead
      cpl_valid     <= 1'b0;
      enc_cpl_valid <= 1'b0;
      dec_due = dec_q.size() != 0 && dec_q[0].due <= cyc && !abort[dec_q[0].job.ring];
      enc_due = enc_q.size() != 0 && enc_q[0].due <= cyc && !abort[enc_q[0].job.ring];
      if (same_cycle_mode) begin
        dec_due = dec_due && enc_due;
        enc_due = dec_due;
      end else begin
        dec_due = dec_due && ($urandom_range(3) != 0);
        enc_due = enc_due && ($urandom_range(3) != 0);
      end
      if (dec_due) begin
        j = dec_q.pop_front();
        descs[j.x].result = make_result(j);
        descs[j.x].has_result = 1'b1;
        descs[j.x].result_edge = int'(cyc) + 1;
        cpl_valid <= 1'b1;
        cpl_req   <= descs[j.x].result;
      end else if (drop_job(dec_q, j) && j.x >= 0 && $urandom_range(99) < late_pct) begin
        descs[j.x].result = make_result(j);
        descs[j.x].has_result = 1'b1;
        descs[j.x].result_edge = int'(cyc) + 1;
        cpl_valid <= 1'b1;
        cpl_req   <= descs[j.x].result;
        late_results++;
      end else if (dup_dec_q.size() != 0) begin
        cpl_valid <= 1'b1;
        cpl_req   <= dup_dec_q.pop_front();
      end
      if (enc_due) begin
        j = enc_q.pop_front();
        descs[j.x].result = make_result(j);
        descs[j.x].has_result = 1'b1;
        descs[j.x].result_edge = int'(cyc) + 1;
        enc_cpl_valid <= 1'b1;
        enc_cpl_req   <= descs[j.x].result;
      end else if (drop_job(enc_q, j) && j.x >= 0 && $urandom_range(99) < late_pct) begin
        descs[j.x].result = make_result(j);
        descs[j.x].has_result = 1'b1;
        descs[j.x].result_edge = int'(cyc) + 1;
        enc_cpl_valid <= 1'b1;
        enc_cpl_req   <= descs[j.x].result;
        late_results++;
      end else if (dup_enc_q.size() != 0) begin
        enc_cpl_valid <= 1'b1;
        enc_cpl_req   <= dup_enc_q.pop_front();
      end

      // busy follows the jobs held, from the cycle after each handshake
      held = busy_force;
      foreach (dec_q[i]) held[dec_q[i].job.ring] = 1'b1;
      foreach (enc_q[i]) held[enc_q[i].job.ring] = 1'b1;
      busy <= held;
    end
  end

  always @(posedge clk) begin
    if (cpl_valid && enc_cpl_valid) same_cycle_results++;
    if (!cpl_ready || !enc_cpl_ready) fail("result port not ready");
  end

  // ===========================================================================
  // Abort monitor
  // ===========================================================================

  // The edge at which abort_o rose is the edge at which the abort took effect.
  logic        [3:0] abort_prev = '0;
  int                abort_live_edge [4] = '{-1, -1, -1, -1};
  int unsigned       quiet_hist      [4];

  always @(posedge clk) begin
    for (int r = 0; r < 4; r++) begin
      quiet_hist[r] = (quiet_hist[r] << 1) | 32'(abort[r] && !busy[r]);
      if (rst_ni && abort[r] && !abort_prev[r]) begin
        abort_live_edge[r] = int'(cyc) - 1;
        foreach (posted[r][i]) begin
          if (descs[posted[r][i]].covered && descs[posted[r][i]].abort_edge < 0) begin
            descs[posted[r][i]].abort_edge = int'(cyc) - 1;
          end
        end
      end
      if (rst_ni && !abort[r] && abort_prev[r]) begin
        // abort_o fell at the previous edge, after four quiet cycles before it
        if (((quiet_hist[r] >> 2) & 32'hF) != 32'hF) begin
          fail($sformatf("ring %0d abort ended without four quiet cycles (0x%0h)", r, quiet_hist[r]
               ));
        end
        foreach (rd_q[i]) begin
          if (int'(rd_q[i].tag[2:1]) == r)
            fail($sformatf("ring %0d abort ended with a read out", r));
        end
        if (rd_busy && int'(rd_cur.tag[2:1]) == r) begin
          fail($sformatf("ring %0d abort ended with read data to come", r));
        end
        if (desc_req_valid && int'(desc_req.tag[2:1]) == r) begin
          fail($sformatf("ring %0d abort ended with a read request waiting", r));
        end
        foreach (pend_q[i]) begin
          if (int'(pend_q[i].tag[2:1]) == r)
            fail($sformatf("ring %0d abort ended with a read not yet issued", r));
        end
        if ((plan_valid_q && int'(plan_tag_q[2:1]) == r) || (ar_busy && int'(ar_cur.tag[2:1]) == r))
        begin
          fail($sformatf("ring %0d abort ended with a read not yet on the bus", r));
        end
      end
      abort_prev[r] = rst_ni && abort[r];
    end
  end

  // ===========================================================================
  // Engine status and counters
  // ===========================================================================

  int unsigned eng_cnt[NE][4];
  int unsigned eng_cnt_next[NE][4];
  int unsigned eng_snap[NE][4];

  // The moved pulses are random until a directed test takes them over. It
  // then asks for a number of pulses per engine, or one pulse on every
  // engine in the cycle after each AR handshake, in which the register file
  // reads.
  bit                         moved_directed = 1'b0;
  int unsigned                moved_left[NE];
  bit                         moved_on_read = 1'b0;

  // preset of ENG_MOVED, copied into the model at the next edge
  bit                         moved_preset_valid = 1'b0;
  logic        [NE-1:0][31:0] moved_preset;

  always_comb begin
    for (int e = 0; e < NE; e++) begin
      eng_cnt_next[e][0] = eng_cnt[e][0] + 32'(eng_status[e].active);
      eng_cnt_next[e][1] = eng_cnt[e][1] + 32'(eng_status[e].job_done);
      eng_cnt_next[e][2] = eng_cnt[e][2] + 32'(eng_status[e].early_exit);
      eng_cnt_next[e][3] = eng_cnt[e][3] + 32'(eng_status[e].moved);
    end
  end

  always @(posedge clk) begin
    for (int e = 0; e < NE; e++) begin
      for (int k = 0; k < 3; k++) eng_cnt[e][k] <= rst_ni ? eng_cnt_next[e][k] : 0;
      eng_cnt[e][3] <= !rst_ni ? 0 : moved_preset_valid ? moved_preset[e] : eng_cnt_next[e][3];
      eng_status[e].active     <= ($urandom_range(1) == 1);
      eng_status[e].job_done   <= ($urandom_range(9) == 0);
      eng_status[e].early_exit <= ($urandom_range(19) == 0);
      eng_status[e].slot_free  <= '0;
      eng_status[e].remaining  <= '0;
      eng_status[e].movable    <= 1'b0;
      eng_status[e].wait_slot  <= 1'b0;
      eng_status[e].taken      <= '0;

      if (!moved_directed) begin
        eng_status[e].moved <= ($urandom_range(7) == 0);
      end else if (moved_left[e] != 0) begin
        eng_status[e].moved <= 1'b1;
        moved_left[e]--;
      end else begin
        eng_status[e].moved <= moved_on_read && lite_req.ar_valid && lite_rsp.ar_ready;
      end
    end
  end

  always @(posedge clk) begin
    if (irq && !irq_last) irq_rise = cyc;
    irq_last = irq;
  end

  // ===========================================================================
  // Reset checks
  // ===========================================================================

  // the first check waits for the first falling edge of the reset
  bit reset_applied = 1'b0;

  always @(negedge rst_ni) reset_applied = 1'b1;

  always @(negedge clk) begin
    if (!rst_ni && reset_applied) begin
      if (lite_rsp.aw_ready || lite_rsp.w_ready || lite_rsp.ar_ready || lite_rsp.b_valid ||
          lite_rsp.r_valid || desc_req_valid || cw_req_valid || cw_dat_valid || set_valid ||
          pbch_valid || uci_valid || abort != '0 || irq) begin
        fail($sformatf(
             "ready or valid high during reset: lite %b, desc %b, cpl %b, jobs %b, abort %b, irq %b",
             {
               lite_rsp.aw_ready,
               lite_rsp.w_ready,
               lite_rsp.ar_ready,
               lite_rsp.b_valid,
               lite_rsp.r_valid
             },
             desc_req_valid,
             {
               cw_req_valid, cw_dat_valid
             },
             {
               set_valid, pbch_valid, uci_valid
             },
             abort,
             irq
             ));
      end
    end
  end

  // ===========================================================================
  // Interrupt coalescing model
  // ===========================================================================

  // IRQ_STATUS.CPL as the register holds it in each cycle. A completion counts
  // in the cycle of its write response, and a register write acts at the end of
  // the cycle after the one in which it is accepted. A read accepted in cycle a
  // returns the value held in a + 1, so the values of the last cycles are kept.
  localparam int CoalHistory = 256;

  typedef struct {
    int unsigned at;
    logic [11:2] word;
    logic [31:0] data;
    logic [3:0]  strb;
  } reg_write_t;

  reg_write_t         model_writes    [$];
  reg_write_t         model_next;
  bit                 model_aw_seen;
  bit                 model_w_seen;
  logic        [15:0] model_coal_count;
  logic        [23:0] model_coal_timer;
  logic        [ 2:0] model_irq_enable;
  int unsigned        model_pending;
  bit                 model_armed;
  int unsigned        model_oldest;
  bit                 model_cpl;
  bit                 model_cpl_held  [CoalHistory];

  function automatic logic [31:0] strobed(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return (old & ~mask) | (data & mask);
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      model_writes.delete();
      model_aw_seen    = 1'b0;
      model_w_seen     = 1'b0;
      model_coal_count = 16'd1;
      model_coal_timer = '0;
      model_irq_enable = '0;
      model_pending    = 0;
      model_armed      = 1'b0;
      model_oldest     = 0;
      model_cpl        = 1'b0;
      foreach (model_cpl_held[i]) model_cpl_held[i] = 1'b0;
    end else begin
      bit          commit;
      bit          fire;
      bit          clear;
      int unsigned limit;

      // irq_o wherever CPL decides it
      if (model_irq_enable[0] && model_cpl && !irq) begin
        fail("irq_o low with IRQ_STATUS.CPL and IRQ_ENABLE.CPL set");
      end
      if (model_irq_enable == 3'b001 && !model_cpl && irq) begin
        fail("irq_o high with IRQ_STATUS.CPL clear and only CPL enabled");
      end

      // count and timer in this cycle
      commit = cw_rsp_valid && !cw_rsp.err;
      limit  = (model_coal_count == 16'd0) ? 1 : 32'(model_coal_count);
      fire   = (model_pending + 32'(commit) >= limit) ||
          (model_armed && model_coal_timer != '0 && cyc - model_oldest >= 32'(model_coal_timer));
      if (fire) begin
        model_pending = 0;
        model_armed   = 1'b0;
      end else if (commit) begin
        model_pending++;
        if (!model_armed) begin
          model_armed  = 1'b1;
          model_oldest = cyc;
        end
      end

      // writes acting at the end of this cycle
      clear = 1'b0;
      while (model_writes.size() != 0 && model_writes[0].at == cyc) begin
        reg_write_t w;
        w = model_writes.pop_front();
        if (w.word == IRQ_STATUS[11:2]) clear = w.strb[0] && w.data[0];
        if (w.word == IRQ_ENABLE[11:2]) begin
          model_irq_enable = 3'(strobed({29'b0, model_irq_enable}, w.data, w.strb));
        end
        if (w.word == COAL_COUNT[11:2]) begin
          model_coal_count = 16'(strobed({16'b0, model_coal_count}, w.data, w.strb));
        end
        if (w.word == COAL_TIMER[11:2]) begin
          model_coal_timer = 24'(strobed({8'b0, model_coal_timer}, w.data, w.strb));
        end
      end
      model_cpl = (model_cpl && !clear) || fire;
      model_cpl_held[(cyc+1)%CoalHistory] = model_cpl;

      // writes accepted in this cycle
      if (lite_req.aw_valid && lite_rsp.aw_ready) begin
        model_aw_seen   = 1'b1;
        model_next.word = lite_req.aw.addr[11:2];
      end
      if (lite_req.w_valid && lite_rsp.w_ready) begin
        model_w_seen    = 1'b1;
        model_next.data = lite_req.w.data;
        model_next.strb = lite_req.w.strb;
      end
      if (model_aw_seen && model_w_seen) begin
        model_next.at = cyc + 1;
        model_writes.push_back(model_next);
        model_aw_seen = 1'b0;
        model_w_seen  = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Register driver
  // ===========================================================================

  int r_ready_pct = 70;
  int b_ready_pct = 70;

  task automatic bus_read(input logic [31:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int unsigned accepted;
    lite_req.ar_valid <= 1'b1;
    lite_req.ar.addr  <= addr;
    lite_req.ar.prot  <= '0;
    do @(posedge clk); while (!lite_rsp.ar_ready);
    accepted = cyc;
    eng_snap = eng_cnt_next;
    lite_req.ar_valid <= 1'b0;
    do begin
      lite_req.r_ready <= ($urandom_range(99) < r_ready_pct);
      @(posedge clk);
    end while (!(lite_rsp.r_valid && lite_req.r_ready));
    data = lite_rsp.r.data;
    resp = lite_rsp.r.resp;
    lite_req.r_ready <= 1'b0;
    if (addr[11:2] == IRQ_STATUS[11:2] && resp == SHM_AXI_OKAY) begin
      check_eq("IRQ_STATUS.CPL against the coalescing model", 64'(data[0]),
               64'(model_cpl_held[(accepted+1)%CoalHistory]));
    end
  endtask

  task automatic wait_b(input int unsigned later, output logic [1:0] resp);
    do begin
      lite_req.b_ready <= ($urandom_range(99) < b_ready_pct);
      @(posedge clk);
      if (lite_rsp.b_valid && cyc <= later) fail("B before the later of AW and W");
    end while (!(lite_rsp.b_valid && lite_req.b_ready));
    resp = lite_rsp.b_resp;
    lite_req.b_ready <= 1'b0;
  endtask

  // mode 0: AW and W together, 1: AW first, 2: W first
  task automatic bus_write(input logic [31:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input int mode, input int skew, output logic [1:0] resp);
    int unsigned aw_cycle;
    int unsigned w_cycle;
    fork
      begin
        if (mode == 2) repeat (skew) @(posedge clk);
        lite_req.aw_valid <= 1'b1;
        lite_req.aw.addr  <= addr;
        lite_req.aw.prot  <= '0;
        do @(posedge clk); while (!lite_rsp.aw_ready);
        aw_cycle = cyc;
        lite_req.aw_valid <= 1'b0;
      end
      begin
        if (mode == 1) repeat (skew) @(posedge clk);
        lite_req.w_valid <= 1'b1;
        lite_req.w.data  <= data;
        lite_req.w.strb  <= strb;
        do @(posedge clk); while (!lite_rsp.w_ready);
        w_cycle = cyc;
        lite_req.w_valid <= 1'b0;
      end
    join
    wait_b((aw_cycle > w_cycle) ? aw_cycle : w_cycle, resp);
  endtask

  // Register accesses from the tests are queued to one driver process, which
  // keeps the generated model small; only the timing tests drive the bus directly.
  typedef struct {
    bit          write;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int          mode;
    int          skew;
  } lite_op_t;

  lite_op_t    lite_ops[$];
  int unsigned lite_issued;
  int unsigned lite_done;
  logic [31:0] lite_rdata;
  logic [1:0]  lite_resp;

  initial begin
    lite_op_t op;
    lite_issued = 0;
    lite_done   = 0;
    forever begin
      @(posedge clk);
      if (lite_ops.size() != 0) begin
        op = lite_ops.pop_front();
        if (op.write) bus_write(op.addr, op.data, op.strb, op.mode, op.skew, lite_resp);
        else bus_read(op.addr, lite_rdata, lite_resp);
        lite_done++;
      end
    end
  end

  task automatic lite_do(input lite_op_t op, output logic [31:0] data, output logic [1:0] resp);
    int unsigned id;
    id = lite_issued;
    lite_issued++;
    lite_ops.push_back(op);
    while (lite_done <= id) @(posedge clk);
    data = lite_rdata;
    resp = lite_resp;
  endtask

  task automatic lite_read(input logic [31:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    lite_op_t op;
    op = '{write: 1'b0, addr: addr, data: 32'h0, strb: 4'h0, mode: 0, skew: 0};
    lite_do(op, data, resp);
  endtask

  task automatic lite_write_mode(input logic [31:0] addr, input logic [31:0] data,
                                 input logic [3:0] strb, input int mode, input int skew,
                                 output logic [1:0] resp);
    lite_op_t    op;
    logic [31:0] unused;
    op = '{write: 1'b1, addr: addr, data: data, strb: strb, mode: mode, skew: skew};
    lite_do(op, unused, resp);
  endtask

  task automatic wr(input logic [31:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    for (int r = 0; r < 4; r++) begin
      if (addr == ring_reg(r, RING_CTRL)) ring_ctrl_shadow[r] = data & 32'h31;
      if (addr == ring_reg(r, RING_STAT) && data[0]) restart_gen[r]++;
    end
    lite_write_mode(addr, data, 4'hF, $urandom_range(2), $urandom_range(3), resp);
    check_eq($sformatf("write response at 0x%0h", addr), 64'(resp), 64'(SHM_AXI_OKAY));
  endtask

  task automatic wr_bytes(input logic [31:0] addr, input logic [31:0] data,
                          input logic [3:0] strb);
    logic [1:0] resp;
    lite_write_mode(addr, data, strb, $urandom_range(2), $urandom_range(3), resp);
    check_eq($sformatf("write response at 0x%0h", addr), 64'(resp), 64'(SHM_AXI_OKAY));
  endtask

  task automatic rd(input logic [31:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    lite_read(addr, data, resp);
    check_eq($sformatf("read response at 0x%0h", addr), 64'(resp), 64'(SHM_AXI_OKAY));
  endtask

  task automatic rd_check(input logic [31:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    rd(addr, data);
    check_eq($sformatf("read of 0x%03h", addr), 64'(data), 64'(expected));
  endtask

  // AW and W handshake exactly at edge h
  task automatic write_at(input logic [31:0] addr, input logic [31:0] data, input int unsigned h);
    logic [1:0] resp;
    if (cyc >= h - 1) fail("write_at scheduled too late");
    while (cyc != h - 1) @(posedge clk);
    lite_req.aw_valid <= 1'b1;
    lite_req.aw.addr  <= addr;
    lite_req.w_valid  <= 1'b1;
    lite_req.w.data   <= data;
    lite_req.w.strb   <= 4'hF;
    @(posedge clk);
    if (!(lite_rsp.aw_ready && lite_rsp.w_ready)) fail("write_at not accepted at once");
    lite_req.aw_valid <= 1'b0;
    lite_req.w_valid  <= 1'b0;
    wait_b(cyc, resp);
  endtask

  // AR handshake exactly at edge h, R taken at once
  task automatic read_at(input logic [31:0] addr, input int unsigned h, output logic [31:0] data);
    if (cyc >= h - 1) fail("read_at scheduled too late");
    while (cyc != h - 1) @(posedge clk);
    lite_req.ar_valid <= 1'b1;
    lite_req.ar.addr  <= addr;
    lite_req.ar.prot  <= '0;
    @(posedge clk);
    if (!lite_rsp.ar_ready) fail("read_at not accepted at once");
    lite_req.ar_valid <= 1'b0;
    lite_req.r_ready  <= 1'b1;
    do @(posedge clk); while (!lite_rsp.r_valid);
    data = lite_rsp.r.data;
    lite_req.r_ready <= 1'b0;
  endtask

  task automatic idle_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // ===========================================================================
  // Software model
  // ===========================================================================

  function automatic void clear_scoreboard();
    for (int r = 0; r < 4; r++) begin
      posted[r].delete();
      posted_total[r] = 0;
      completed[r]    = 0;
      fetch_count[r]  = 0;
      prod_rung[r]    = 0;
      abort_live_edge[r] = -1;
    end
    by_addr.delete();
    descs.delete();
    committed_total = 0;
    cons_written    = 0;
    desc_err_ring_q.delete();
    fetch_log.delete();
    cpl_err_flag = 1'b0;
    for (int r = 0; r < 4; r++) abort_over[r] = 1'b1;
  endfunction

  task automatic setup_rings(int unsigned cpl_size_log);
    for (int r = 0; r < 4; r++) begin
      ring_base[r] = 32'h0001_0000 * (r + 1) + 32'h40 * $urandom_range(15);
      ring_log[r]  = 3 + r % 2;
      wr(ring_reg(r, RING_BASE), ring_base[r]);
      wr(ring_reg(r, RING_SIZE), ring_log[r]);
      wr(ring_reg(r, RING_CTRL), 32'h1);
    end
    cpl_base = 32'h0008_0000 + 32'h10 * $urandom_range(255);
    cpl_log  = cpl_size_log;
    wr(CPL_BASE, cpl_base);
    wr(CPL_SIZE, cpl_log);
    wr(CPL_CTRL, 1);
    wr(CTRL, 1);
  endtask

  // ===========================================================================
  // Reference checks of the descriptor fields
  // ===========================================================================

  logic [7:0] pbch_lmax[3] = '{8'd4, 8'd8, 8'd64};

  function automatic bit search_ok_ref(desc_t x);
    return x.word[3][7:0] != 0 && x.word[3][7:0] <= 64 && x.word[2][3:0] == 0 &&
        x.word[4][3:0] == 0 && x.word[6] != 0 && x.word[6][7:0] <= 140 &&
        x.word[6][15:8] <= 140 && x.word[6][23:16] <= 140 && x.word[6][31:24] <= 140 &&
        x.word[7][3:0] != 0;
  endfunction

  function automatic bit pbch_ok_ref(desc_t x);
    int lmax;
    lmax = int'(x.word[5][23:16]);
    return x.word[4] % 16384 == 864 && x.word[5] % 1024 <= 1007 &&
        (lmax == 4 || lmax == 8 || lmax == 64) && x.word[6] % 16 == 0;
  endfunction

  // 38.212 clause 6.3.1.2 segmentation and clause 6.3.1.3 CRC lengths
  function automatic bit uci_ok_ref(int a, int e);
    int c;
    int a_padded;
    int k_r;
    int e_r;
    int n_pc;
    if (a < 12 || a > 1706 || e < 1 || e > 8192) return 1'b0;
    c = (a >= 1013 || (a >= 360 && e >= 1088)) ? 2 : 1;
    a_padded = c * ((a + c - 1) / c);
    k_r = a_padded / c + ((a <= 19) ? 6 : 11);
    e_r = e / c;
    n_pc = (a <= 19) ? 3 : 0;
    return e_r >= k_r + n_pc;
  endfunction

  // smallest E that the reference accepts for a given A
  function automatic int uci_min_e(int a);
    for (int e = 1; e <= 8192; e++) begin
      if (uci_ok_ref(a, e)) return e;
    end
    return 8193;
  endfunction

  function automatic int make_desc(int r, logic [7:0] typ, bit bad, bit armed);
    desc_t x;
    x.ring   = r;
    x.idx    = posted_total[r];
    x.typ    = typ;
    x.cookie = $urandom();
    x.armed  = armed;
    foreach (x.word[i]) x.word[i] = $urandom();
    x.word[0] = {24'($urandom()), typ};
    x.word[1] = x.cookie;
    if (typ == SHM_DESC_SEARCH) begin
      x.word[2] = $urandom();
      x.word[2][3:0] = 4'h0;
      x.word[3] = $urandom();
      x.word[3][7:0] = 8'($urandom_range(64, 1));
      x.word[4] = $urandom();
      x.word[4][3:0] = 4'h0;
      for (int s = 0; s < 4; s++) begin
        x.word[6][8*s+:8] = ($urandom_range(3) == 0) ? 8'd0 : 8'($urandom_range(140, 1));
      end
      if (x.word[6] == 0) x.word[6][7:0] = 8'd40;
      x.word[7][3:0] = 4'($urandom_range(15, 1));
      if (bad) begin
        case ($urandom_range(
            6
        ))
          0: x.word[3][7:0] = 8'd0;
          1: x.word[3][7:0] = 8'($urandom_range(255, 65));
          2: x.word[2][3:0] = 4'($urandom_range(15, 1));
          3: x.word[4][3:0] = 4'($urandom_range(15, 1));
          4: x.word[6] = 32'h0;
          5: x.word[7][3:0] = 4'h0;
          default: x.word[6][8*$urandom_range(3)+:8] = 8'($urandom_range(255, 141));
        endcase
      end
    end
    if (typ == SHM_DESC_PBCH) begin
      x.word[4] = {18'($urandom()), 14'd864};
      x.word[5] = $urandom();
      x.word[5][9:0] = 10'($urandom_range(1007));
      x.word[5][23:16] = pbch_lmax[$urandom_range(2)];
      x.word[6][3:0] = 4'h0;
      if (bad) begin
        case ($urandom_range(
            3
        ))
          0: x.word[4][13:0] = ($urandom_range(1) == 0) ? 14'd863 : 14'($urandom_range(16383, 865));
          1: x.word[5][9:0] = 10'($urandom_range(1023, 1008));
          2: x.word[5][23:16] = 8'($urandom_range(255) & ~32'h4C);
          default: x.word[6][3:0] = 4'($urandom_range(15, 1));
        endcase
      end
    end
    if (typ == SHM_DESC_UCI) begin
      int a;
      int e;
      a = $urandom_range(1706, 12);
      e = uci_min_e(a) + $urandom_range(($urandom_range(3) == 0) ? 8192 : 40);
      if (e > 8192) e = 8192;
      if (bad) begin
        case ($urandom_range(
            4
        ))
          0: a = $urandom_range(11);
          1: a = $urandom_range(2047, 1707);
          2: e = 0;
          3: e = $urandom_range(16383, 8193);
          default: e = $urandom_range(uci_min_e(a) - 1, uci_min_e(a) > 60 ? uci_min_e(a) - 60 : 1);
        endcase
      end
      x.word[3] = {21'($urandom()), 11'(a)};
      x.word[4] = {18'($urandom()), 14'(e)};
    end
    x.job_ok = (typ == SHM_DESC_SEARCH && r == 0 && search_ok_ref(x)) ||
        (typ == SHM_DESC_PBCH && r == 1 && pbch_ok_ref(x)) ||
        (typ == SHM_DESC_UCI && r == 2 &&
         uci_ok_ref(int'(x.word[3] % 2048), int'(x.word[4] % 16384)));
    x.read_edge = -1;
    x.read_err = 1'b0;
    x.result_edge = -1;
    x.covered = 1'b0;
    x.abort_edge = -1;
    x.min_gen = 0;
    for (int k = 0; k < 3; k++) x.fence_snap[k] = posted_total[k];
    x.addr = ring_base[r] + 64 * (x.idx & ((1 << ring_log[r]) - 1));
    descs.push_back(x);
    return descs.size() - 1;
  endfunction

  function automatic bit room(int r);
    return posted[r].size() < (1 << ring_log[r]);
  endfunction

  // place a descriptor in memory; the doorbell is separate
  function automatic void place(int id);
    desc_t x;
    x = descs[id];
    for (int w = 0; w < 16; w++) mem_wr32(x.addr + 4 * w, x.word[w]);
    by_addr[x.addr] = id;
    posted[x.ring].push_back(id);
    posted_total[x.ring]++;
  endfunction

  task automatic post(int r, logic [7:0] typ, bit bad = 0, bit armed = 0);
    place(make_desc(r, typ, bad, armed));
  endtask

  task automatic doorbell(int r);
    prod_rung[r] = posted_total[r];
    wr(ring_reg(r, RING_PROD), posted_total[r] & 32'hFFFF);
  endtask

  task automatic consume();
    cons_written = committed_total;
    wr(CPL_CONS, cons_written & 32'hFFFF);
  endtask

  function automatic int unsigned outstanding();
    return posted[0].size() + posted[1].size() + posted[2].size() + posted[3].size();
  endfunction

  // recover from descriptor and completion errors as software would
  task automatic service_errors(bit check_regs);
    logic [31:0] data;
    while (desc_err_ring_q.size() != 0) begin
      int r;
      r = desc_err_ring_q.pop_front();
      if (check_regs) begin
        rd_check(ring_reg(r, RING_STAT), 1);
        rd(ERR_STATUS, data);
        check_eq("ERR_STATUS.DESC", 64'(data[4+r]), 1);
      end
      wr(ERR_STATUS, 32'h10 << r);
      wr(IRQ_STATUS, 32'h2);
      wr(ring_reg(r, RING_STAT), 1);
    end
    if (cpl_err_flag) begin
      cpl_err_flag = 1'b0;
      if (check_regs) begin
        rd_check(CPL_STAT, 1);
        rd_check(ERR_ADDR, cpl_err_addr);
        rd(ERR_STATUS, data);
        check_eq("ERR_STATUS.CPL_WR", 64'(data[0]), 1);
      end
      wr(ERR_STATUS, 32'h1);
      wr(IRQ_STATUS, 32'h2);
      wr(CPL_STAT, 1);
    end
  endtask

  task automatic drain_body(int unsigned limit);
    int unsigned start;
    start = cyc;
    while (outstanding() != 0 && cyc - start < limit) begin
      consume();
      service_errors(1'b0);
      idle_cycles(4);
    end
    consume();
    if (outstanding() != 0) begin
      fail($sformatf("drain: %0d descriptors never completed", outstanding()));
      for (int r = 0; r < 4; r++) begin
        if (posted[r].size() != 0)
          $display("  ring %0d next index %0d", r, descs[posted[r][0]].idx);
      end
    end
  endtask

  // drain runs in its own process for the same reason as the register driver
  int unsigned drain_requests;
  int unsigned drain_served;
  int unsigned drain_limit;

  initial begin
    drain_requests = 0;
    drain_served   = 0;
    forever begin
      @(posedge clk);
      if (drain_served != drain_requests) begin
        drain_body(drain_limit);
        drain_served++;
      end
    end
  end

  task automatic drain(int unsigned limit);
    drain_limit = limit;
    drain_requests++;
    while (drain_served != drain_requests) @(posedge clk);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic do_reset();
    rst_ni   <= 1'b0;
    lite_req <= '0;
    idle_cycles(3);
    clear_scoreboard();
    rst_ni <= 1'b1;
  endtask

  // A read and a write go out in the cycle in which reset ends. The readies are
  // flops that are low in reset, so the handshakes land one edge later and
  // both accesses complete.
  task automatic test_first_access();
    int unsigned first;
    bit          ar_done;
    bit          aw_done;
    bit          w_done;
    bit          r_done;
    bit          b_done;
    first = cyc;
    lite_req.ar_valid <= 1'b1;
    lite_req.ar.addr  <= ID;
    lite_req.aw_valid <= 1'b1;
    lite_req.aw.addr  <= ID;
    lite_req.w_valid  <= 1'b1;
    lite_req.w.data   <= 32'hFFFF_FFFF;
    lite_req.w.strb   <= 4'hF;
    lite_req.r_ready  <= 1'b1;
    lite_req.b_ready  <= 1'b1;
    @(posedge clk);
    if (lite_rsp.ar_ready || lite_rsp.aw_ready || lite_rsp.w_ready) begin
      fail("ready high in the first cycle after reset");
    end
    {ar_done, aw_done, w_done, r_done, b_done} = '0;
    while (!(r_done && b_done) && cyc < first + 20) begin
      if (lite_rsp.ar_ready) ar_done = 1'b1;
      if (lite_rsp.aw_ready) aw_done = 1'b1;
      if (lite_rsp.w_ready) w_done = 1'b1;
      lite_req.ar_valid <= lite_req.ar_valid && !lite_rsp.ar_ready;
      lite_req.aw_valid <= lite_req.aw_valid && !lite_rsp.aw_ready;
      lite_req.w_valid  <= lite_req.w_valid && !lite_rsp.w_ready;
      if (lite_rsp.r_valid && !r_done) begin
        r_done = 1'b1;
        check_eq("ID read in the first cycle", 64'(lite_rsp.r.data), 64'h5348_4D53);
        check_eq("ID read response", 64'(lite_rsp.r.resp), 0);
      end
      if (lite_rsp.b_valid && !b_done) begin
        b_done = 1'b1;
        check_eq("write response in the first cycle", 64'(lite_rsp.b_resp), 0);
      end
      @(posedge clk);
    end
    if (!(ar_done && aw_done && w_done && r_done && b_done)) begin
      fail("access presented in the first cycle after reset did not complete");
    end
    lite_req <= '0;
    @(posedge clk);
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    logic [ 1:0] resp;
    rd_check(ID, 32'h5348_4D53);
    rd_check(BUILD_REG, (BUILD == 0) ? 32'h0008_2002 : 32'h0008_0801);
    rd_check(CTRL, 0);
    rd_check(STATUS, 1);
    rd_check(IRQ_STATUS, 0);
    rd_check(IRQ_ENABLE, 0);
    rd_check(COAL_COUNT, 1);
    rd_check(COAL_TIMER, 0);
    rd_check(ERR_STATUS, 0);
    rd_check(ERR_ADDR, 0);
    rd_check(VERSION, 32'h0001_0001);
    for (int r = 0; r < 4; r++) begin
      rd_check(ring_reg(r, RING_BASE), 0);
      rd_check(ring_reg(r, RING_SIZE), 1);
      rd_check(ring_reg(r, RING_PROD), 0);
      rd_check(ring_reg(r, RING_CONS), 0);
      rd_check(ring_reg(r, RING_CTRL), 0);
      rd_check(ring_reg(r, RING_STAT), 0);
    end
    rd_check(CPL_BASE, 0);
    rd_check(CPL_SIZE, 1);
    rd_check(CPL_PROD, 0);
    rd_check(CPL_CONS, 0);
    rd_check(CPL_CTRL, 0);
    rd_check(CPL_STAT, 0);

    // unmapped offsets answer SLVERR and read zero
    for (int i = 0; i < 12; i++) begin
      logic [31:0] a;
      a = (i == 0) ? 32'h02C : (i == 1) ? 32'h0FC : (i == 2) ? 32'h118 : (i == 3) ? 32'h11C :
          (i == 4) ? 32'h180 : (i == 5) ? 32'h1E0 : (i == 6) ? 32'h218 : (i == 7) ? 32'h2FC :
          (i == 8) ? 32'h3FC : (i == 9) ? 32'h400 : (i == 10) ? 32'hFFC : 32'h300 + 32'h10 * NE;
      lite_read(a, data, resp);
      check_eq($sformatf("unmapped read response at 0x%0h", a), 64'(resp), 64'(SHM_AXI_SLVERR));
      check_eq($sformatf("unmapped read data at 0x%0h", a), 64'(data), 0);
      lite_write_mode(a, 32'hFFFF_FFFF, 4'hF, i % 3, 1, resp);
      check_eq($sformatf("unmapped write response at 0x%0h", a), 64'(resp), 64'(SHM_AXI_SLVERR));
    end

    // engine counters of the build's engines are mapped
    for (int e = 0; e < NE; e++) begin
      for (int k = 0; k < 4; k++) begin
        lite_read(32'h300 + 32'h10 * e + 4 * k, data, resp);
        check_eq("engine counter response", 64'(resp), 0);
        check_eq($sformatf("engine %0d counter %0d", e, k), 64'(data), 64'(eng_snap[e][k]));
      end
    end
  endtask

  task automatic test_read_write();
    logic [1:0] resp;
    // read-write fields and reserved bits
    wr(IRQ_ENABLE, 32'hFFFF_FFFF);
    rd_check(IRQ_ENABLE, 32'h7);
    wr(IRQ_ENABLE, 0);
    wr(COAL_COUNT, 32'hFFFF_ABCD);
    rd_check(COAL_COUNT, 32'hABCD);
    wr(COAL_TIMER, 32'hFF12_3456);
    rd_check(COAL_TIMER, 32'h12_3456);
    for (int r = 0; r < 4; r++) begin
      wr(ring_reg(r, RING_BASE), 32'hDEAD_BEEF);
      rd_check(ring_reg(r, RING_BASE), 32'hDEAD_BEC0);
      wr(ring_reg(r, RING_SIZE), 32'hF7);
      rd_check(ring_reg(r, RING_SIZE), 32'h7);
      wr(ring_reg(r, RING_SIZE), 0);
      rd_check(ring_reg(r, RING_SIZE), 1);
      wr(ring_reg(r, RING_CTRL), 32'hFFFF_FE30);
      rd_check(ring_reg(r, RING_CTRL), 32'h30);
      // base and size hold while the ring is enabled
      wr(ring_reg(r, RING_CTRL), 32'h21);
      wr(ring_reg(r, RING_BASE), 32'h1234_5600);
      wr(ring_reg(r, RING_SIZE), 5);
      rd_check(ring_reg(r, RING_BASE), 32'hDEAD_BEC0);
      rd_check(ring_reg(r, RING_SIZE), 1);
      wr(ring_reg(r, RING_CTRL), 0);
      wr(ring_reg(r, RING_BASE), 0);
      // read-only and W1C registers keep their values
      wr(ring_reg(r, RING_CONS), 32'hFFFF);
      rd_check(ring_reg(r, RING_CONS), 0);
      wr(ring_reg(r, RING_STAT), 1);
      rd_check(ring_reg(r, RING_STAT), 0);
    end
    wr(CPL_BASE, 32'hCAFE_F00D);
    rd_check(CPL_BASE, 32'hCAFE_F000);
    wr(CPL_SIZE, 0);
    rd_check(CPL_SIZE, 1);
    wr(CPL_CONS, 32'h1_2345);
    rd_check(CPL_CONS, 32'h2345);
    wr(CPL_CONS, 0);
    wr(CPL_CTRL, 1);
    wr(CPL_BASE, 0);
    rd_check(CPL_BASE, 32'hCAFE_F000);
    wr(CPL_CTRL, 0);
    wr(CPL_BASE, 0);
    wr(CPL_PROD, 32'h55);
    rd_check(CPL_PROD, 0);
    wr(ID, 0);
    rd_check(ID, 32'h5348_4D53);
    wr(VERSION, 32'hFFFF_FFFF);
    rd_check(VERSION, 32'h0001_0001);
    wr(VERSION, 0);
    rd_check(VERSION, 32'h0001_0001);
    wr(ERR_ADDR, 32'hFFFF_FFFF);
    rd_check(ERR_ADDR, 0);
    wr(IRQ_STATUS, 7);
    rd_check(IRQ_STATUS, 0);

    // byte strobes
    wr(COAL_TIMER, 0);
    lite_write_mode(COAL_TIMER, 32'h00AA_BBCC, 4'b0010, 0, 0, resp);
    rd_check(COAL_TIMER, 32'h0000_BB00);
    lite_write_mode(COAL_TIMER, 32'h00DD_EEFF, 4'b0101, 1, 2, resp);
    rd_check(COAL_TIMER, 32'h00DD_BBFF);
    lite_write_mode(ring_reg(2, RING_PROD), 32'h0000_1234, 4'b0001, 2, 3, resp);
    rd_check(ring_reg(2, RING_PROD), 32'h34);
    lite_write_mode(ring_reg(2, RING_PROD), 32'h0000_5678, 4'b0000, 0, 0, resp);
    rd_check(ring_reg(2, RING_PROD), 32'h34);
    wr(ring_reg(2, RING_PROD), 0);
    wr(COAL_TIMER, 0);
    wr(COAL_COUNT, 1);
  endtask

  task automatic test_skew();
    logic [ 1:0] resp;
    logic [31:0] value;
    for (int i = 0; i < 30; i++) begin
      value = $urandom() & 32'hFF_FFFF;
      lite_write_mode(COAL_TIMER, value, 4'hF, i % 3, $urandom_range(6), resp);
      check_eq("skewed write response", 64'(resp), 0);
      rd_check(COAL_TIMER, value);
    end
    wr(COAL_TIMER, 0);
  endtask

  // a read and a write of one register accepted in the same cycle
  task automatic test_read_write_same_cycle();
    logic [31:0] data;
    wr(COAL_TIMER, 32'h111);
    lite_req.ar_valid <= 1'b1;
    lite_req.ar.addr  <= COAL_TIMER;
    lite_req.aw_valid <= 1'b1;
    lite_req.aw.addr  <= COAL_TIMER;
    lite_req.w_valid  <= 1'b1;
    lite_req.w.data   <= 32'h222;
    lite_req.w.strb   <= 4'hF;
    @(posedge clk);
    if (!(lite_rsp.ar_ready && lite_rsp.aw_ready && lite_rsp.w_ready)) begin
      fail("read and write not accepted together");
    end
    lite_req.ar_valid <= 1'b0;
    lite_req.aw_valid <= 1'b0;
    lite_req.w_valid  <= 1'b0;
    lite_req.r_ready  <= 1'b1;
    lite_req.b_ready  <= 1'b1;
    do @(posedge clk); while (!lite_rsp.r_valid);
    data = lite_rsp.r.data;
    lite_req.r_ready <= 1'b0;
    lite_req.b_ready <= 1'b0;
    check_eq("read beside a write returns the old value", 64'(data), 64'h111);
    idle_cycles(2);
    rd_check(COAL_TIMER, 32'h222);
    wr(COAL_TIMER, 0);
  endtask

  // Address bits [1:0] select nothing. Every access goes to the word with
  // them cleared, and byte strobes act on that word as given.
  task automatic test_unaligned();
    logic [31:0] words[$];
    logic [31:0] unmapped[4];
    logic [31:0] aligned;
    logic [31:0] data;
    logic [31:0] ring_ctrl;
    logic [ 1:0] resp;

    drain(20000);
    words = '{ID, BUILD_REG, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE, COAL_COUNT, COAL_TIMER,
              ERR_STATUS, ERR_ADDR, VERSION, CPL_BASE, CPL_SIZE, CPL_PROD, CPL_CONS, CPL_CTRL,
              CPL_STAT};
    for (int r = 0; r < 4; r++) begin
      for (int offset = RING_BASE; offset <= RING_STAT; offset += 4) begin
        words.push_back(ring_reg(r, offset));
      end
    end

    // reads
    foreach (words[i]) begin
      rd(words[i], aligned);
      for (int low = 1; low < 4; low++) begin
        rd(words[i] | 32'(low), data);
        check_eq($sformatf("read of 0x%03h", words[i] | 32'(low)), 64'(data), 64'(aligned));
      end
    end
    for (int e = 0; e < NE; e++) begin
      for (int k = 0; k < 4; k++) begin
        for (int low = 1; low < 4; low++) begin
          lite_read(eng_reg(e, 4 * k) | 32'(low), data, resp);
          check_eq("engine counter response", 64'(resp), 64'(SHM_AXI_OKAY));
          check_eq($sformatf("engine %0d counter %0d at byte %0d", e, k, low), 64'(data),
                   64'(eng_snap[e][k]));
        end
      end
    end

    // read-write registers, whole words and single bytes
    wr_bytes(IRQ_ENABLE | 32'h1, 32'h5, 4'hF);
    rd_check(IRQ_ENABLE, 32'h5);
    wr(IRQ_ENABLE, 0);
    wr_bytes(COAL_COUNT | 32'h2, 32'h1234, 4'hF);
    rd_check(COAL_COUNT, 32'h1234);
    wr(COAL_COUNT, 1);
    wr_bytes(COAL_TIMER | 32'h3, 32'hAB_CDEF, 4'hF);
    rd_check(COAL_TIMER, 32'hAB_CDEF);
    wr_bytes(COAL_TIMER | 32'h2, 32'h0055_0000, 4'b0100);
    rd_check(COAL_TIMER, 32'h55_CDEF);
    wr_bytes(COAL_TIMER | 32'h1, 32'h0000_9900, 4'b0010);
    rd_check(COAL_TIMER, 32'h55_99EF);
    wr(COAL_TIMER, 0);
    wr(ring_reg(2, RING_CTRL), 0);
    wr_bytes(ring_reg(2, RING_BASE) | 32'h1, 32'h0004_5680, 4'hF);
    rd_check(ring_reg(2, RING_BASE), 32'h0004_5680);
    wr(ring_reg(2, RING_BASE), ring_base[2]);
    wr_bytes(ring_reg(2, RING_CTRL) | 32'h2, 32'h20, 4'hF);
    rd_check(ring_reg(2, RING_CTRL), 32'h20);
    check_eq("priority written at an unaligned address", 64'(ring_prio[2]), 2);
    wr(ring_reg(2, RING_CTRL), 32'h1);
    wr(CPL_CTRL, 0);
    wr_bytes(CPL_BASE | 32'h2, 32'h000A_0000, 4'hF);
    rd_check(CPL_BASE, 32'h000A_0000);
    wr(CPL_BASE, cpl_base);
    wr(CPL_CTRL, 1);

    // read-only registers ignore the write and answer OKAY
    wr_bytes(ID | 32'h2, 0, 4'hF);
    rd_check(ID, 32'h5348_4D53);
    wr_bytes(CPL_PROD | 32'h1, 32'hFFFF, 4'hF);
    rd_check(CPL_PROD, committed_total & 32'hFFFF);

    // doorbell, CPL_CONS and IRQ_STATUS.CPL clear
    wr(IRQ_STATUS, 1);
    post(3, SHM_DESC_NOP);
    prod_rung[3] = posted_total[3];
    wr_bytes(ring_reg(3, RING_PROD) | 32'h2, posted_total[3] & 32'hFFFF, 4'hF);
    while (outstanding() != 0) @(posedge clk);
    idle_cycles(4);
    rd(IRQ_STATUS, data);
    check_eq("IRQ_STATUS.CPL after a completion", 64'(data[0]), 1);
    wr_bytes(IRQ_STATUS | 32'h3, 1, 4'hF);
    rd(IRQ_STATUS, data);
    check_eq("IRQ_STATUS.CPL cleared at byte 3", 64'(data[0]), 0);
    cons_written = committed_total;
    wr_bytes(CPL_CONS | 32'h1, cons_written & 32'hFFFF, 4'hF);
    rd_check(CPL_CONS, cons_written & 32'hFFFF);

    // ABORT by its byte, then ABORT_DONE clear and restart
    ring_ctrl = ring_ctrl_shadow[1];
    prepare_abort(1);
    wr_bytes(ring_reg(1, RING_CTRL) | 32'h1, 32'h100, 4'b0010);
    wait_abort_done(1);
    rd_check(ring_reg(1, RING_CTRL), ring_ctrl);
    wr_bytes(ring_reg(1, RING_STAT) | 32'h2, 32'h4, 4'hF);
    rd_check(ring_reg(1, RING_STAT), 1);
    wr_bytes(ring_reg(1, RING_STAT) | 32'h3, 32'h1, 4'hF);
    rd_check(ring_reg(1, RING_STAT), 0);
    wr_bytes(IRQ_STATUS | 32'h1, 32'h4, 4'hF);
    rd(IRQ_STATUS, data);
    check_eq("IRQ_STATUS.ABORT cleared at byte 1", 64'(data[2]), 0);
    post(1, SHM_DESC_NOP);
    doorbell(1);
    drain(20000);

    // unmapped words stay unmapped whatever the low bits
    unmapped = '{32'h02D, 32'h21A, 32'h3FF, (32'h300 + 32'h10 * NE) | 32'h2};
    foreach (unmapped[i]) begin
      lite_read(unmapped[i], data, resp);
      check_eq($sformatf("unmapped read response at 0x%0h", unmapped[i]), 64'(resp),
               64'(SHM_AXI_SLVERR));
      check_eq($sformatf("unmapped read data at 0x%0h", unmapped[i]), 64'(data), 0);
      lite_write_mode(unmapped[i], 32'hFFFF_FFFF, 4'hF, 0, 0, resp);
      check_eq($sformatf("unmapped write response at 0x%0h", unmapped[i]), 64'(resp),
               64'(SHM_AXI_SLVERR));
    end
  endtask

  // counter reads return the value before that cycle's increment
  task automatic test_counters();
    logic [31:0] data;
    for (int i = 0; i < 20; i++) begin
      int e;
      int k;
      e = $urandom_range(NE - 1);
      k = $urandom_range(3);
      rd(32'h300 + 32'h10 * e + 4 * k, data);
      check_eq($sformatf("engine %0d counter %0d", e, k), 64'(data), 64'(eng_snap[e][k]));
      idle_cycles($urandom_range(40));
    end
  endtask

  task automatic wait_moved();
    for (int e = 0; e < NE; e++) begin
      while (moved_left[e] != 0) @(posedge clk);
    end
    idle_cycles(2);
  endtask

  task automatic test_eng_moved();
    logic [31:0] count[NE];
    logic [31:0] data;
    moved_directed = 1'b1;
    idle_cycles(2);

    // pulses of one engine reach its own counter alone
    for (int e = 0; e < NE; e++) begin
      for (int i = 0; i < NE; i++) rd(eng_reg(i, ENG_MOVED), count[i]);
      moved_left[e] = 5 + e;
      wait_moved();
      for (int i = 0; i < NE; i++) begin
        logic [31:0] expected;
        expected = count[i] + ((i == e) ? 32'(5 + e) : 32'd0);
        rd(eng_reg(i, ENG_MOVED), data);
        check_eq($sformatf("ENG_MOVED of engine %0d after %0d pulses on engine %0d", i, 5 + e, e),
                 64'(data), 64'(expected));
        check_eq($sformatf("ENG_MOVED of engine %0d against the model", i), 64'(data),
                 64'(eng_snap[i][3]));
      end
    end

    // a write leaves the count alone
    for (int e = 0; e < NE; e++) begin
      rd(eng_reg(e, ENG_MOVED), count[e]);
      wr(eng_reg(e, ENG_MOVED), 32'hFFFF_FFFF);
      wr(eng_reg(e, ENG_MOVED), 0);
      rd_check(eng_reg(e, ENG_MOVED), count[e]);
    end

    // a read in the cycle of an increment returns the count before it
    for (int e = 0; e < NE; e++) begin
      rd(eng_reg(e, ENG_MOVED), count[e]);
      moved_on_read = 1'b1;
      rd(eng_reg(e, ENG_MOVED), data);
      moved_on_read = 1'b0;
      check_eq($sformatf("ENG_MOVED of engine %0d read beside its increment", e), 64'(data),
               64'(count[e]));
      check_eq("ENG_MOVED read beside its increment against the model", 64'(data),
               64'(eng_snap[e][3]));
      rd_check(eng_reg(e, ENG_MOVED), count[e] + 1);
    end

    // 2^32 pulses are out of reach, so the counters are forced near the top
    // for one edge. The flops keep the value after the release.
    for (int e = 0; e < NE; e++) moved_preset[e] = 32'hFFFF_FFFD + 32'(e);
    @(negedge clk);
    force u_dut.u_csr.eng_moved_q = moved_preset;
    moved_preset_valid = 1'b1;
    @(negedge clk);
    release u_dut.u_csr.eng_moved_q;
    moved_preset_valid = 1'b0;
    for (int e = 0; e < NE; e++) rd_check(eng_reg(e, ENG_MOVED), moved_preset[e]);
    for (int e = 0; e < NE; e++) moved_left[e] = 4;
    wait_moved();
    for (int e = 0; e < NE; e++) begin
      rd_check(eng_reg(e, ENG_MOVED), 32'd1 + 32'(e));
    end

    moved_directed = 1'b0;
  endtask

  task automatic test_prefetch();
    int unsigned prior;
    set_hold = 1'b1;
    prior = fetch_count[0];
    for (int i = 0; i < 4; i++) post(0, SHM_DESC_SEARCH);
    doorbell(0);
    idle_cycles(300);
    check_eq("prefetch depth with the search unit stalled", 64'(fetch_count[0] - prior), 2);
    rd_check(ring_reg(0, RING_CONS), posted_total[0] - 2);
    set_hold = 1'b0;
    drain(20000);
    check_eq("all search sets fetched", 64'(fetch_count[0] - prior), 4);
  endtask

  task automatic test_priority();
    wr(CTRL, 0);
    fetch_log.delete();
    wr(ring_reg(0, RING_CTRL), 32'h01);
    wr(ring_reg(1, RING_CTRL), 32'h11);
    wr(ring_reg(2, RING_CTRL), 32'h31);
    wr(ring_reg(3, RING_CTRL), 32'h11);
    check_eq("ring priorities to the decode queue", 64'(ring_prio), 64'({2'd1, 2'd3, 2'd1, 2'd0}));
    for (int r = 0; r < 4; r++) begin
      for (int i = 0; i < 4; i++) post(r, SHM_DESC_NOP);
      doorbell(r);
    end
    desc_lat_min   = 60;
    desc_lat_max   = 60;
    desc_ready_pct = 100;
    wr(CTRL, 1);
    idle_cycles(40);
    // ring 2 fills its two slots, then rings 1 and 3 take turns, ring 0 waits
    if (fetch_log.size() < 6) begin
      fail($sformatf("priority: only %0d fetches", fetch_log.size()));
    end else begin
      check_eq("priority fetch 0", 64'(fetch_log[0]), 2);
      check_eq("priority fetch 1", 64'(fetch_log[1]), 2);
      check_eq("round robin fetch 2 and 3", 64'(fetch_log[2] + fetch_log[3]), 4);
      check_eq("round robin alternates", 64'(fetch_log[2] != fetch_log[3]), 1);
      check_eq("round robin fetch 4 and 5", 64'(fetch_log[4] + fetch_log[5]), 4);
      check_eq("round robin alternates again", 64'(fetch_log[4] != fetch_log[5]), 1);
      check_eq("low priority waits", 64'(fetch_log.size() == 6 ? 1 : fetch_log[6] == 0), 1);
    end
    desc_lat_min   = 2;
    desc_lat_max   = 20;
    desc_ready_pct = 80;
    drain(20000);
    for (int r = 0; r < 4; r++) wr(ring_reg(r, RING_CTRL), 32'h1);
  endtask

  task automatic test_wrap_full();
    int unsigned prior;
    // small completion ring, several wraps
    wr(CPL_CTRL, 0);
    cpl_log = 1;
    wr(CPL_SIZE, cpl_log);
    wr(CPL_CTRL, 1);
    for (int n = 0; n < 5; n++) begin
      for (int i = 0; i < 3; i++) post(n % 4, SHM_DESC_NOP);
      doorbell(n % 4);
      drain(20000);
    end

    // full ring: exactly two records, then nothing until CPL_CONS moves
    consume();
    prior = committed_total;
    for (int i = 0; i < 6; i++) post(3, SHM_DESC_NOP);
    doorbell(3);
    idle_cycles(500);
    check_eq("records written into a full ring", 64'(committed_total - prior), 2);
    rd_check(CPL_PROD, (prior + 2) & 32'hFFFF);
    drain(20000);
    check_eq("records after the ring drained", 64'(committed_total - prior), 6);
    wr(CPL_CTRL, 0);
    cpl_log = 4;
    wr(CPL_SIZE, cpl_log);
    wr(CPL_CTRL, 1);
  endtask

  task automatic test_desc_error();
    logic [31:0] data;
    int unsigned failed;
    // the third of six descriptors fails while later ones are in flight
    failed = posted_total[1] + 2;
    for (int i = 0; i < 6; i++) post(1, (i % 2 != 0) ? SHM_DESC_NOP : SHM_DESC_PBCH, 0, i == 2);
    doorbell(1);
    wait (desc_err_ring_q.size() != 0);
    idle_cycles(5);
    void'(desc_err_ring_q.pop_front());
    rd_check(ring_reg(1, RING_STAT), 1);
    rd_check(ring_reg(1, RING_CONS), (failed + 1) & 32'hFFFF);
    rd(ERR_STATUS, data);
    check_eq("ERR_STATUS after descriptor error", 64'(data), 64'h20);
    rd(IRQ_STATUS, data);
    check_eq("IRQ_STATUS.ERR after descriptor error", 64'(data[1]), 1);
    idle_cycles(200);
    check_eq("ring 1 stopped after its error", 64'(completed[1]), 64'(failed + 1));
    wr(ERR_STATUS, 32'h20);
    wr(IRQ_STATUS, 2);
    rd_check(ERR_STATUS, 0);
    rd(IRQ_STATUS, data);
    check_eq("IRQ_STATUS.ERR cleared", 64'(data[1]), 0);
    wr(ring_reg(1, RING_STAT), 1);
    rd_check(ring_reg(1, RING_STAT), 0);
    drain(20000);
  endtask

  task automatic test_cpl_error();
    logic [31:0] data;
    int unsigned prior;
    prior = committed_total;
    cw_err_next = 1'b1;
    for (int i = 0; i < 3; i++) post(3, SHM_DESC_NOP);
    doorbell(3);
    wait (cpl_err_flag);
    idle_cycles(300);
    check_eq("no record while the completion ring is stopped", 64'(committed_total), 64'(prior));
    rd_check(CPL_STAT, 1);
    rd_check(ERR_ADDR, cpl_err_addr);
    rd_check(ERR_STATUS, 1);
    rd(IRQ_STATUS, data);
    check_eq("IRQ_STATUS.ERR after completion error", 64'(data[1]), 1);
    rd_check(CPL_PROD, prior & 32'hFFFF);
    cpl_err_flag = 1'b0;
    wr(ERR_STATUS, 1);
    wr(IRQ_STATUS, 2);
    wr(CPL_STAT, 1);
    // the failed record is written again, to the same address
    wait (committed_total != prior);
    check_eq("rewrite address", 64'(cpl_err_addr),
             64'(32'(cpl_base + 16 * (prior & ((1 << cpl_log) - 1)))));
    drain(20000);
  endtask

  // After a completion write error with the ring disabled, software moves the
  // ring and then enables and restarts it, in either order. The failed record
  // goes out first, at the new CPL_BASE.
  task automatic recover_moved_cpl(bit restart_first, int unsigned target);
    int unsigned shown;
    rd_check(CPL_STAT, 1);
    rd_check(ERR_ADDR, cpl_err_addr);
    cpl_err_flag = 1'b0;
    wr(ERR_STATUS, 1);
    wr(IRQ_STATUS, 2);
    cpl_base = ((cpl_base & 32'hFFFF_0000) ^ 32'h0010_0000) + 32'h10 * $urandom_range(255);
    wr(CPL_BASE, cpl_base);
    rd_check(CPL_BASE, cpl_base);
    shown = cw_req_log.size();
    wr(restart_first ? CPL_STAT : CPL_CTRL, 1);
    idle_cycles(100);
    check_eq("record write with the ring disabled or stopped", 64'(cw_req_log.size()),
             64'(shown));
    wr(restart_first ? CPL_CTRL : CPL_STAT, 1);
    while (committed_total < target) @(posedge clk);
  endtask

  // CPL_CTRL.EN cleared while a record write is under way. The write
  // completes, CPL_PROD counts it on OKAY, and no other record write starts
  // until the ring is enabled again.
  task automatic test_cpl_disable_in_write();
    int unsigned prior;
    int unsigned shown;
    int unsigned h;
    int unsigned seen[3];

    // request, data or response held over the clear
    for (int err = 0; err < 2; err++) begin
      for (int phase = 0; phase < 3; phase++) begin
        consume();
        prior       = committed_total;
        cw_req_hold = (phase == 0);
        cw_dat_hold = (phase <= 1);
        cw_lat_min  = (phase == 2) ? 40 : 1;
        cw_lat_max  = (phase == 2) ? 40 : 12;
        cw_err_next = (err != 0);
        for (int i = 0; i < 3; i++) post(3, SHM_DESC_NOP);
        doorbell(3);
        case (phase)
          0: while (!cw_req_valid) @(posedge clk);
          1: while (cw_addr_q.size() == 0) @(posedge clk);
          default: while (cw_rsp_q.size() == 0) @(posedge clk);
        endcase
        idle_cycles(1);
        shown = cw_req_log.size();
        wr(CPL_CTRL, 0);
        if (phase == 0 && !cw_req_valid) fail("record request withdrawn after CPL_CTRL.EN clear");
        idle_cycles(20);
        cw_req_hold = 1'b0;
        cw_dat_hold = 1'b0;
        while (committed_total == prior && !cpl_err_flag) @(posedge clk);
        idle_cycles(200);
        check_eq($sformatf("record requests after CPL_CTRL.EN clear, phase %0d", phase),
                 64'(cw_req_log.size()), 64'(shown));
        check_eq("records written over CPL_CTRL.EN clear", 64'(committed_total - prior),
                 (err != 0) ? 0 : 1);
        rd_check(CPL_PROD, committed_total & 32'hFFFF);
        if (err != 0) recover_moved_cpl(phase[0], prior + 1);
        else wr(CPL_CTRL, 1);
        drain(20000);
      end
    end
    cw_lat_min = 1;
    cw_lat_max = 12;

    // Clear accepted in cycle h, swept across the forming of a record. The
    // request is then raised before h, after h or not until EN is set again.
    desc_lat_min   = 10;
    desc_lat_max   = 10;
    desc_gaps      = 1'b0;
    desc_ready_pct = 100;
    ar_stall_fix   = 0;
    desc_wait_fix  = 0;
    cw_ready_pct   = 100;
    cw_lat_min     = 20;
    cw_lat_max     = 20;
    seen           = '{0, 0, 0};
    for (int offset = 2; offset < 32; offset++) begin
      int unsigned n;
      int unsigned after;
      consume();
      prior = committed_total;
      cw_err_next = offset[0];
      cw_req_log.delete();
      n = fetch_log.size();
      post(3, SHM_DESC_NOP);
      post(3, SHM_DESC_NOP);
      doorbell(3);
      while (fetch_log.size() == n) @(posedge clk);
      h = fetch_cycle + 32'(offset);
      write_at(CPL_CTRL, 0, h);
      idle_cycles(150);
      after = 0;
      foreach (cw_req_log[i]) after += 32'(cw_req_log[i] > h);
      if (after > 1) fail($sformatf("%0d record requests after CPL_CTRL.EN clear", after));
      check_eq("records written over a swept CPL_CTRL.EN clear", 64'(committed_total - prior),
               64'(cpl_err_flag ? 0 : cw_req_log.size()));
      rd_check(CPL_PROD, committed_total & 32'hFFFF);
      if (cw_req_log.size() == 0) seen[2]++;
      else if (after != 0) seen[1]++;
      else seen[0]++;
      if (cpl_err_flag) begin
        recover_moved_cpl(offset[1], prior + 1);
      end else begin
        cw_err_next = 1'b0;
        wr(CPL_CTRL, 1);
      end
      drain(20000);
    end
    $display("completion ring disabled: request before the clear %0d, after it %0d, held %0d",
             seen[0], seen[1], seen[2]);
    foreach (seen[i]) begin
      if (seen[i] == 0) fail($sformatf("CPL_CTRL.EN clear sweep never met case %0d", i));
    end
    desc_lat_min   = 2;
    desc_lat_max   = 20;
    desc_gaps      = 1'b1;
    desc_ready_pct = 80;
    ar_stall_fix   = -1;
    desc_wait_fix  = -1;
    cw_ready_pct   = 80;
    cw_lat_min     = 1;
    cw_lat_max     = 12;
  endtask

  task automatic test_fence();
    int unsigned fence_before;
    // ring 0 holds a set that has not been fetched when the FENCE is read
    wr(ring_reg(0, RING_CTRL), 0);
    post(0, SHM_DESC_SEARCH);
    doorbell(0);
    fence_before = completed[3];
    post(3, SHM_DESC_FENCE);
    post(3, SHM_DESC_NOP);
    doorbell(3);
    idle_cycles(400);
    check_eq("FENCE waits for the unfetched set", 64'(completed[3]), 64'(fence_before));
    wr(ring_reg(0, RING_CTRL), 1);
    drain(20000);
    check_eq("FENCE and NOP done", 64'(completed[3]), 64'(fence_before + 2));

    // a FENCE on the wrong ring is a parameter error
    post(2, SHM_DESC_FENCE);
    doorbell(2);
    drain(20000);
  endtask

  task automatic test_types();
    // every type on every ring, good and bad search sets
    for (int r = 0; r < 4; r++) begin
      post(r, SHM_DESC_SEARCH);
      post(r, SHM_DESC_PBCH);
      post(r, SHM_DESC_UCI);
      post(r, SHM_DESC_NOP);
      post(r, 8'h7E);
      post(r, SHM_DESC_SEARCH, 1);
      if (r == 3) post(r, SHM_DESC_FENCE);
      doorbell(r);
    end
    drain(40000);
  endtask

  task automatic test_coalescing();
    int unsigned start;
    int unsigned rise;
    wr(IRQ_STATUS, 3);
    wr(IRQ_ENABLE, 1);
    // by count: the third completion raises the interrupt
    wr(COAL_COUNT, 3);
    wr(COAL_TIMER, 0);
    for (int i = 0; i < 2; i++) post(3, SHM_DESC_NOP);
    doorbell(3);
    drain(20000);
    idle_cycles(50);
    if (irq) fail("interrupt after two of three completions");
    rd_check(IRQ_STATUS, 0);
    post(3, SHM_DESC_NOP);
    doorbell(3);
    drain(20000);
    idle_cycles(2);
    check_eq("count interrupt cycle", 64'(irq_rise), 64'(commit_cycle + 1));
    wr(IRQ_STATUS, 1);
    if (irq) fail("interrupt still high after W1C");

    // by timer: 64 cycles after the oldest completion
    wr(COAL_COUNT, 100);
    wr(COAL_TIMER, 64);
    post(2, SHM_DESC_NOP);
    doorbell(2);
    drain(20000);
    start = commit_cycle;
    while (!irq && cyc < start + 200) @(posedge clk);
    idle_cycles(2);
    rise = irq_rise;
    check_eq("timer interrupt cycle", 64'(rise), 64'(start + 65));
    wr(IRQ_STATUS, 1);

    // COAL_COUNT of 0 acts as 1
    wr(COAL_COUNT, 0);
    wr(COAL_TIMER, 0);
    post(2, SHM_DESC_NOP);
    doorbell(2);
    drain(20000);
    idle_cycles(2);
    check_eq("count of 0 acts as 1", 64'(irq), 1);
    wr(IRQ_STATUS, 1);
    wr(IRQ_ENABLE, 0);
    wr(COAL_COUNT, 1);
  endtask

  // W1C or restart in the very cycle of a hardware set
  task automatic test_set_beats_clear();
    int unsigned h;
    // IRQ_STATUS.CPL: timer fires at commit + T, the clear lands in the same cycle
    wr(IRQ_STATUS, 3);
    wr(COAL_COUNT, 100);
    wr(COAL_TIMER, 40);
    post(3, SHM_DESC_NOP);
    doorbell(3);
    while (outstanding() != 0) @(posedge clk);
    h = commit_cycle + 40 - 1;
    write_at(IRQ_STATUS, 1, h);
    rd_check(IRQ_STATUS, 1);
    wr(IRQ_STATUS, 1);
    rd_check(IRQ_STATUS, 0);
    wr(COAL_TIMER, 0);
    wr(COAL_COUNT, 1);
    drain(20000);
    wr(IRQ_STATUS, 1);

    // ERR_STATUS.CPL_WR, IRQ_STATUS.ERR and CPL_STAT: error response in the clear cycle
    cw_lat_min   = 8;
    cw_lat_max   = 8;
    cw_ready_pct = 100;
    for (int reg_sel = 0; reg_sel < 3; reg_sel++) begin
      int unsigned dat;
      logic [31:0] target;
      logic [31:0] value;
      wr(IRQ_STATUS, 3);
      target = (reg_sel == 0) ? ERR_STATUS : (reg_sel == 1) ? IRQ_STATUS : CPL_STAT;
      value = (reg_sel == 0) ? 32'h1 : (reg_sel == 1) ? 32'h2 : 32'h1;
      cw_err_next = 1'b1;
      dat = cpl_dat_cycle;
      post(3, SHM_DESC_NOP);
      doorbell(3);
      while (cpl_dat_cycle == dat) @(posedge clk);
      // the response is taken at edge dat + 8, the clear must land there too
      h = cpl_dat_cycle + 8 - 1;
      write_at(target, value, h);
      rd_check(target, value);
      cpl_err_flag = 1'b0;
      wr(ERR_STATUS, 1);
      wr(IRQ_STATUS, 2);
      wr(CPL_STAT, 1);
      drain(20000);
    end
    cw_lat_min = 1;
    cw_lat_max = 12;
    cw_ready_pct = 80;

    // RING_STAT restart or ERR_STATUS.DESC clear in the cycle of a new descriptor error
    desc_lat_min = 10;
    desc_lat_max = 10;
    desc_gaps = 1'b0;
    desc_ready_pct = 100;
    ar_stall_fix = 0;
    for (int reg_sel = 0; reg_sel < 2; reg_sel++) begin
      int unsigned n;
      logic [31:0] target;
      logic [31:0] value;
      target = (reg_sel == 0) ? ring_reg(2, RING_STAT) : ERR_STATUS;
      value = (reg_sel == 0) ? 32'h1 : 32'h40;
      n = fetch_log.size();
      post(2, SHM_DESC_NOP, 0, 1);
      doorbell(2);
      while (fetch_log.size() == n) @(posedge clk);
      // request taken at edge q, beats at q + 11 to q + 14, error handled one edge later
      h = fetch_cycle + 10 + 4;
      write_at(target, value, h);
      rd_check(target, value);
      wait (desc_err_ring_q.size() != 0);
      service_errors(1'b1);
      drain(20000);
    end
    desc_lat_min = 2;
    desc_lat_max = 20;
    desc_gaps = 1'b1;
    desc_ready_pct = 80;
    ar_stall_fix = -1;
  endtask

  // n NOPs on ring 3, with the cycles of the first and last write responses
  task automatic complete_nops(int n, output int unsigned first, output int unsigned last);
    int unsigned target;
    consume();
    target = committed_total + 32'(n);
    commit_log.delete();
    for (int i = 0; i < n; i++) post(3, SHM_DESC_NOP);
    doorbell(3);
    while (committed_total < target) @(posedge clk);
    first = commit_log[0];
    last  = commit_log[commit_log.size()-1];
  endtask

  // irq_o, with IRQ_ENABLE.CPL alone, first high in cycle at
  task automatic expect_rise(int unsigned at, string what);
    while (cyc <= at + 2) @(posedge clk);
    check_eq(what, 64'(irq_rise), 64'(at));
  endtask

  task automatic clear_cpl();
    wr(IRQ_STATUS, 1);
    if (irq) fail("irq_o high after IRQ_STATUS.CPL was cleared");
    irq_rise = 0;
  endtask

  // COAL_COUNT written at or below the completions already counted sets CPL
  // from the second cycle after the write is accepted
  task automatic test_coal_count_lowered();
    int unsigned first;
    int unsigned last;
    int unsigned h;
    logic [31:0] data;
    // new COAL_COUNT, read cycle after the write, whether it fires
    int cases[][3] = '{'{3, 1, 1}, '{3, 2, 1}, '{5, 2, 1}, '{0, 1, 1}, '{6, 2, 0}};
    int b_ready_was;

    b_ready_was = b_ready_pct;
    b_ready_pct = 100;
    wr(IRQ_ENABLE, 1);

    // timer off, five completions counted against 100
    foreach (cases[i]) begin
      wr(COAL_TIMER, 0);
      wr(COAL_COUNT, 100);
      clear_cpl();
      complete_nops(5, first, last);
      idle_cycles(20);
      if (irq_rise != 0) fail("CPL set before COAL_COUNT was lowered");
      h = cyc + 4;
      fork
        write_at(COAL_COUNT, 32'(cases[i][0]), h);
        read_at(IRQ_STATUS, h + 32'(cases[i][1]), data);
      join
      check_eq($sformatf("IRQ_STATUS.CPL read %0d cycles after COAL_COUNT %0d over 5 counted",
                         cases[i][1], cases[i][0]), 64'(data[0]),
               64'(cases[i][2] != 0 && cases[i][1] >= 2));
      if (cases[i][2] != 0) begin
        expect_rise(h + 3, $sformatf("irq_o after COAL_COUNT %0d over 5 counted", cases[i][0]));
      end else begin
        idle_cycles(50);
        check_eq("no CPL with COAL_COUNT above the count", 64'(irq_rise), 0);
        complete_nops(1, first, last);
        expect_rise(last + 1, "irq_o at the completion that reaches COAL_COUNT");
      end
    end

    // timer on, the count fires first and restarts the timer
    wr(COAL_TIMER, 400);
    wr(COAL_COUNT, 100);
    clear_cpl();
    complete_nops(3, first, last);
    h = cyc + 4;
    if (h + 10 > first + 400) fail("completions too slow for the timer case");
    write_at(COAL_COUNT, 2, h);
    expect_rise(h + 3, "irq_o after COAL_COUNT 2 over 3 counted, timer running");
    clear_cpl();
    while (cyc < first + 450) @(posedge clk);
    check_eq("timer restarted by the count", 64'(irq_rise), 0);

    // timer on, count lowered but not reached
    wr(COAL_COUNT, 100);
    clear_cpl();
    complete_nops(3, first, last);
    h = cyc + 4;
    write_at(COAL_COUNT, 4, h);
    expect_rise(first + 401, "irq_o by the timer after COAL_COUNT 4 over 3 counted");

    clear_cpl();
    wr(COAL_TIMER, 0);
    wr(COAL_COUNT, 1);
    wr(IRQ_ENABLE, 0);
    b_ready_pct = b_ready_was;
  endtask

  // COAL_TIMER written at or below the time already waited, or from 0
  task automatic test_coal_timer_lowered();
    int unsigned first;
    int unsigned last;
    int unsigned h;
    int unsigned waited;
    int unsigned value;
    int b_ready_was;

    b_ready_was = b_ready_pct;
    b_ready_pct = 100;
    wr(IRQ_ENABLE, 1);
    wr(COAL_COUNT, 100);
    // 0: below the time waited, 1: equal to it, 2: one above, 3: from 0
    for (int kind = 0; kind < 4; kind++) begin
      wr(COAL_TIMER, (kind == 3) ? 0 : 1000);
      clear_cpl();
      complete_nops(1, first, last);
      idle_cycles(150);
      h = cyc + 4;
      // the register holds the new value from h + 2
      waited = h + 2 - first;
      value = (kind == 0) ? waited - 60 : (kind == 1) ? waited : (kind == 2) ? waited + 1 : 100;
      write_at(COAL_TIMER, value, h);
      expect_rise((kind == 2) ? h + 4 : h + 3, $sformatf(
                  "irq_o after COAL_TIMER %0d with %0d cycles waited", value, waited));
    end
    clear_cpl();
    wr(COAL_TIMER, 0);
    wr(COAL_COUNT, 1);
    wr(IRQ_ENABLE, 0);
    b_ready_pct = b_ready_was;
  endtask

  // The count and the timer restart each time CPL is set, also when it is
  // still set. Each case leaves CPL set while the restart happens, clears it,
  // and then expects the count or time from the restart.
  task automatic test_coal_restart_while_set();
    int unsigned first;
    int unsigned last;
    int unsigned c2;
    int unsigned c3;

    wr(IRQ_ENABLE, 1);

    // count of 3, seven completions and two more after the clear
    wr(COAL_TIMER, 0);
    wr(COAL_COUNT, 3);
    clear_cpl();
    complete_nops(3, first, last);
    expect_rise(last + 1, "irq_o at the third completion");
    complete_nops(4, first, last);
    idle_cycles(4);
    clear_cpl();
    complete_nops(1, first, last);
    idle_cycles(30);
    check_eq("no CPL at the eighth completion", 64'(irq_rise), 0);
    complete_nops(1, first, last);
    expect_rise(last + 1, "irq_o at the ninth completion");

    // timer of 150 fires again while set, and restarts
    wr(COAL_COUNT, 100);
    wr(COAL_TIMER, 150);
    clear_cpl();
    complete_nops(1, first, last);
    expect_rise(first + 151, "irq_o by the timer");
    complete_nops(1, c2, last);
    while (cyc < c2 + 200) @(posedge clk);
    complete_nops(1, c3, last);
    clear_cpl();
    if (cyc + 10 > c3 + 150) fail("clear too late for the timer case");
    expect_rise(c3 + 151, "irq_o by the timer of the completion after the clear");

    // count of 2 fires while set and restarts the timer of 300
    wr(COAL_COUNT, 2);
    wr(COAL_TIMER, 300);
    clear_cpl();
    complete_nops(2, first, last);
    expect_rise(last + 1, "irq_o at the second completion");
    complete_nops(1, c3, last);
    complete_nops(1, first, last);
    if (last >= c3 + 290) fail("completions too slow for the count case");
    clear_cpl();
    while (cyc < c3 + 350) @(posedge clk);
    check_eq("timer restarted by the count while CPL was set", 64'(irq_rise), 0);
    complete_nops(2, first, last);
    expect_rise(last + 1, "irq_o at the second completion after the clear");

    // timer of 150 fires while set and restarts the count of 3
    wr(COAL_COUNT, 3);
    wr(COAL_TIMER, 150);
    clear_cpl();
    complete_nops(1, first, last);
    expect_rise(first + 151, "irq_o by the timer with one completion");
    complete_nops(2, c2, last);
    if (last >= c2 + 140) fail("completions too slow for the timer case");
    while (cyc < c2 + 160) @(posedge clk);
    clear_cpl();
    complete_nops(1, first, last);
    expect_rise(first + 151, "irq_o by the timer, count restarted while CPL was set");

    clear_cpl();
    wr(COAL_TIMER, 0);
    wr(COAL_COUNT, 1);
    wr(IRQ_ENABLE, 0);
  endtask

  // clearing EN with a fetch in flight lets that descriptor finish
  task automatic test_disable_in_flight();
    int unsigned first;
    int unsigned done_before;
    int unsigned fetched;
    desc_lat_min = 50;
    desc_lat_max = 50;
    for (int global_en = 0; global_en < 2; global_en++) begin
      first = fetch_count[1];
      done_before = completed[1];
      for (int i = 0; i < 4; i++) post(1, SHM_DESC_NOP);
      doorbell(1);
      while (fetch_count[1] == first) @(posedge clk);
      if (global_en == 1) wr(CTRL, 0);
      else wr(ring_reg(1, RING_CTRL), 0);
      fetched = fetch_count[1];
      idle_cycles(300);
      check_eq("no fetch after EN cleared", 64'(fetch_count[1]), 64'(fetched));
      check_eq("fetched descriptors completed", 64'(completed[1] - done_before),
               64'(fetched - first));
      wr(CTRL, 1);
      wr(ring_reg(1, RING_CTRL), 1);
      drain(20000);
    end
    desc_lat_min = 2;
    desc_lat_max = 20;
  endtask

  task automatic test_random(int unsigned steps, int err_pct);
    logic [31:0] data;
    cw_err_pct = err_pct;
    for (int unsigned s = 0; s < steps; s++) begin
      int r;
      int n;
      r = $urandom_range(3);
      n = $urandom_range(3, 1);
      for (int i = 0; i < n && room(r); i++) begin
        int t;
        logic [7:0] typ;
        t = $urandom_range(9);
        case (r)
          0: typ = (t < 7) ? SHM_DESC_SEARCH : (t < 9) ? SHM_DESC_NOP : SHM_DESC_FENCE;
          1: typ = (t < 6) ? SHM_DESC_PBCH : (t < 9) ? SHM_DESC_NOP : SHM_DESC_SEARCH;
          2: typ = (t < 6) ? SHM_DESC_UCI : (t < 9) ? SHM_DESC_NOP : 8'h00;
          default: typ = (t < 5) ? SHM_DESC_NOP : (t < 9) ? SHM_DESC_FENCE : SHM_DESC_UCI;
        endcase
        post(r, typ, $urandom_range(9) == 0, ($urandom_range(99) < err_pct));
      end
      doorbell(r);
      if ($urandom_range(2) == 0) consume();
      if ($urandom_range(15) == 0) begin
        wr(ring_reg($urandom_range(3), RING_CTRL), 32'h1 | ($urandom_range(3) << 4));
      end
      if ($urandom_range(7) == 0) begin
        int e;
        int k;
        e = $urandom_range(NE - 1);
        k = $urandom_range(3);
        rd(32'h300 + 32'h10 * e + 4 * k, data);
        check_eq("engine counter in traffic", 64'(data), 64'(eng_snap[e][k]));
      end
      service_errors(1'b1);
      idle_cycles($urandom_range(30));
    end
    drain(200000);
    cw_err_pct = 0;
    service_errors(1'b0);
  endtask

  // ===========================================================================
  // PBCH and UCI descriptors
  // ===========================================================================

  task automatic post_pbch(int e, int cell_id, int lmax, logic [31:0] result_addr,
                           logic [17:0] e_reserved = '0);
    int id;
    id = make_desc(1, SHM_DESC_PBCH, 0, 0);
    descs[id].word[4] = {e_reserved, 14'(e)};
    descs[id].word[5][9:0] = 10'(cell_id);
    descs[id].word[5][23:16] = 8'(lmax);
    descs[id].word[6] = result_addr;
    descs[id].job_ok = pbch_ok_ref(descs[id]);
    place(id);
  endtask

  task automatic post_uci(int a, int e);
    int id;
    id = make_desc(2, SHM_DESC_UCI, 0, 0);
    descs[id].word[3][10:0] = 11'(a);
    descs[id].word[4][13:0] = 14'(e);
    descs[id].job_ok = uci_ok_ref(a, e);
    place(id);
  endtask

  // batches that fit the ring, each drained before the next
  task automatic flush_posts(int r, int batch);
    if (posted[r].size() >= batch) begin
      doorbell(r);
      drain(20000);
    end
  endtask

  task automatic test_pbch_uci_fields();
    int unsigned jobs_before;
    // A, E, and whether the block fits, worked by hand from 38.212 clause 6.3.1
    int cases[][3] = '{
        '{11, 100, 0},
        '{12, 21, 1},
        '{12, 20, 0},
        '{13, 22, 1},
        '{13, 21, 0},
        '{19, 28, 1},
        '{19, 27, 0},
        '{20, 31, 1},
        '{20, 30, 0},
        '{701, 712, 1},
        '{701, 711, 0},
        '{359, 370, 1},
        '{359, 369, 0},
        '{359, 1087, 1},
        '{359, 1088, 1},
        '{360, 371, 1},
        '{360, 370, 0},
        '{360, 1087, 1},
        '{360, 1088, 1},
        '{361, 1088, 1},
        '{1012, 1023, 1},
        '{1012, 1022, 0},
        '{1012, 1030, 1},
        '{1012, 1087, 1},
        '{1012, 1088, 1},
        '{1013, 1036, 1},
        '{1013, 1035, 0},
        '{1013, 1030, 0},
        '{1013, 1087, 1},
        '{1013, 1088, 1},
        '{1705, 1728, 1},
        '{1705, 1727, 0},
        '{1706, 1728, 1},
        '{1706, 1727, 0},
        '{1706, 8192, 1},
        '{1707, 8192, 0},
        '{2047, 8192, 0},
        '{12, 8192, 1},
        '{12, 8193, 0},
        '{100, 0, 0},
        '{100, 16383, 0},
        '{0, 100, 0}
    };
    int lmax_values[] = '{4, 8, 64, 0, 5, 7, 9, 16, 32, 63, 65, 128, 255};

    // the reference agrees with the hand-worked cases
    foreach (cases[i]) begin
      check_eq($sformatf("reference for A %0d E %0d", cases[i][0], cases[i][1]), 64'(uci_ok_ref(
               cases[i][0], cases[i][1])), 64'(cases[i][2]));
    end

    jobs_before = completed[2];
    foreach (cases[i]) begin
      post_uci(cases[i][0], cases[i][1]);
      flush_posts(2, 6);
    end
    // reserved bits above A and E are ignored
    for (int i = 0; i < 6; i++) begin
      int id;
      id = make_desc(2, SHM_DESC_UCI, 0, 0);
      descs[id].word[3] = {21'h1F_FFFF, 11'd500};
      descs[id].word[4] = {18'h3_FFFF, 14'(511 + i)};
      descs[id].job_ok = uci_ok_ref(500, 511 + i);
      place(id);
    end
    flush_posts(2, 1);
    check_eq("UCI descriptors completed", 64'(completed[2] - jobs_before), 64'(cases.size() + 6));

    jobs_before = completed[1];
    post_pbch(864, 0, 4, 32'h1000);
    post_pbch(864, 1007, 8, 32'hFFFF_FFF0);
    post_pbch(864, 1008, 8, 32'h1000);
    post_pbch(864, 1023, 64, 32'h1000);
    post_pbch(863, 5, 4, 32'h1000);
    post_pbch(865, 5, 4, 32'h1000);
    post_pbch(0, 5, 4, 32'h1000);
    post_pbch(864, 5, 64, 32'h1000, 18'h3_FFFF);
    flush_posts(1, 1);
    foreach (lmax_values[i]) begin
      post_pbch(864, 500, lmax_values[i], 32'h2000);
      flush_posts(1, 8);
    end
    for (int low = 1; low < 16; low += 7) post_pbch(864, 500, 8, 32'h2000 | 32'(low));
    flush_posts(1, 1);
    check_eq("PBCH descriptors completed", 64'(completed[1] - jobs_before),
             64'(32'(8 + lmax_values.size() + 3)));
  endtask

  // a decode result and an encode result in the same cycle, many times
  task automatic test_same_cycle_results();
    int unsigned count_start;
    count_start = same_cycle_results;
    same_cycle_mode = 1'b1;
    for (int n = 0; n < 6; n++) begin
      for (int i = 0; i < 3; i++) begin
        post(n % 2, (n % 2 != 0) ? SHM_DESC_PBCH : SHM_DESC_SEARCH);
        post(2, SHM_DESC_UCI);
      end
      doorbell(n % 2);
      doorbell(2);
      drain(20000);
    end
    same_cycle_mode = 1'b0;
    if (same_cycle_results - count_start < 10) begin
      fail($sformatf("only %0d results met in one cycle", same_cycle_results - count_start));
    end
  endtask

  // second results for jobs that are done but not yet written are dropped
  task automatic test_duplicate_results();
    int x0;
    int x2;
    wr(CPL_CTRL, 0);
    post(0, SHM_DESC_SEARCH);
    x0 = posted[0][posted[0].size()-1];
    post(2, SHM_DESC_UCI);
    x2 = posted[2][posted[2].size()-1];
    doorbell(0);
    doorbell(2);
    while (!(descs[x0].has_result && descs[x2].has_result)) @(posedge clk);
    if (descs[x0].job_ok) begin
      shm_cpl_req_t c;
      c = descs[x0].result;
      c.status = SHM_ST_WRITE_ERR;
      c.count = ~c.count;
      dup_dec_q.push_back(c);
    end
    if (descs[x2].job_ok) begin
      shm_cpl_req_t c;
      c = descs[x2].result;
      c.status = (c.status == SHM_ST_OK) ? SHM_ST_READ_ERR : SHM_ST_OK;
      dup_enc_q.push_back(c);
    end
    idle_cycles(50);
    wr(CPL_CTRL, 1);
    drain(20000);
  endtask

  // ===========================================================================
  // Ring abort
  // ===========================================================================

  function automatic void prepare_abort(int r);
    abort_limit[r] = prod_rung[r];
    abort_over[r]  = 1'b0;
    foreach (posted[r][i]) begin
      if (descs[posted[r][i]].idx < abort_limit[r]) begin
        descs[posted[r][i]].covered    = 1'b1;
        descs[posted[r][i]].abort_edge = -1;
      end
    end
  endfunction

  task automatic start_abort(int r);
    prepare_abort(r);
    wr(ring_reg(r, RING_CTRL), ring_ctrl_shadow[r] | 32'h100);
  endtask

  task automatic wait_abort_done(int r, bit service = 1'b1, int unsigned limit = 100000);
    logic [31:0] data;
    int unsigned start;
    start = cyc;
    do begin
      if (service) consume();
      idle_cycles(8);
      rd(ring_reg(r, RING_STAT), data);
    end while (data[1] && cyc - start < limit);
    if (data[1]) fail($sformatf("ring %0d abort never ended", r));
    abort_over[r] = 1'b1;
    check_eq($sformatf("ring %0d RING_STAT after its abort", r), 64'(data), 5);
    foreach (posted[r][i]) begin
      if (descs[posted[r][i]].covered) begin
        fail($sformatf("ring %0d index %0d not completed by its abort", r, descs[posted[r][i]].idx
             ));
      end
    end
    rd_check(ring_reg(r, RING_CONS), abort_limit[r] & 32'hFFFF);
    rd(IRQ_STATUS, data);
    check_eq("IRQ_STATUS.ABORT after abort", 64'(data[2]), 1);
    abort_live_edge[r] = -1;
    aborts_done++;
  endtask

  task automatic restart_ring(int r);
    wr(ring_reg(r, RING_STAT), 32'h5);
    wr(IRQ_STATUS, 32'h4);
    rd_check(ring_reg(r, RING_STAT), 0);
  endtask

  task automatic test_abort_idle();
    wr(IRQ_STATUS, 7);
    wr(IRQ_ENABLE, 4);
    start_abort(1);
    wait_abort_done(1);
    idle_cycles(2);
    if (!irq) fail("no interrupt at abort done");
    // ABORT_DONE clears alone, and the ring stays stopped
    wr(ring_reg(1, RING_STAT), 4);
    rd_check(ring_reg(1, RING_STAT), 1);
    wr(IRQ_STATUS, 4);
    idle_cycles(1);
    if (irq) fail("interrupt still high after IRQ_STATUS.ABORT was cleared");
    rd_check(IRQ_STATUS, 0);
    wr(IRQ_ENABLE, 0);
    post(1, SHM_DESC_NOP);
    post(1, SHM_DESC_PBCH);
    doorbell(1);
    idle_cycles(200);
    check_eq("stopped ring after abort reads nothing", 64'(posted[1].size()), 2);
    wr(ring_reg(1, RING_STAT), 1);
    drain(20000);
  endtask

  task automatic test_abort_disabled();
    int unsigned count_start;
    wr(ring_reg(0, RING_CTRL), 0);
    for (int i = 0; i < 3; i++) post(0, SHM_DESC_SEARCH);
    doorbell(0);
    count_start = aborted_records;
    start_abort(0);
    wait_abort_done(0);
    check_eq("never-read descriptors aborted", 64'(aborted_records - count_start), 3);
    restart_ring(0);
    wr(ring_reg(0, RING_CTRL), 1);
    for (int i = 0; i < 2; i++) post(0, SHM_DESC_SEARCH);
    doorbell(0);
    drain(20000);
  endtask

  task automatic test_abort_stopped();
    int unsigned count_start;
    post(2, SHM_DESC_NOP);
    post(2, SHM_DESC_NOP, 0, 1);
    post(2, SHM_DESC_UCI);
    post(2, SHM_DESC_UCI);
    doorbell(2);
    wait (desc_err_ring_q.size() != 0);
    void'(desc_err_ring_q.pop_front());
    idle_cycles(50);
    rd_check(ring_reg(2, RING_STAT), 1);
    count_start   = aborted_records;
    busy_force[2] = 1'b1;
    start_abort(2);
    idle_cycles(5);
    // a restart during the abort leaves the ring stopped
    wr(ring_reg(2, RING_STAT), 1);
    rd_check(ring_reg(2, RING_STAT), 3);
    busy_force[2] = 1'b0;
    wait_abort_done(2);
    check_eq("descriptors after the failed one aborted", 64'(aborted_records - count_start), 2);
    wr(ERR_STATUS, 32'h40);
    wr(IRQ_STATUS, 2);
    restart_ring(2);
    drain(20000);
  endtask

  // jobs in the units, prefetched descriptors and unread ones, with busy held
  task automatic test_abort_busy(int r);
    int unsigned count_start;
    logic [7:0] typ;
    typ = (r == 0) ? SHM_DESC_SEARCH : (r == 1) ? SHM_DESC_PBCH : SHM_DESC_UCI;
    search_lat_min = 300;
    search_lat_max = 400;
    enc_lat_min    = 300;
    enc_lat_max    = 400;
    for (int i = 0; i < 7; i++) post(r, (i == 3) ? SHM_DESC_NOP : typ);
    doorbell(r);
    idle_cycles(80);
    busy_force[r] = 1'b1;
    count_start   = aborted_records;
    start_abort(r);
    idle_cycles(40);
    rd_check(ring_reg(r, RING_STAT), 2);
    check_eq("abort held while busy", 64'(abort[r]), 1);
    busy_force[r] = 1'b0;
    wait_abort_done(r);
    if (aborted_records - count_start < 5) begin
      fail($sformatf("ring %0d abort: only %0d records aborted", r, aborted_records - count_start));
    end
    search_lat_min = 1;
    search_lat_max = 40;
    enc_lat_min    = 1;
    enc_lat_max    = 40;
    restart_ring(r);
    for (int i = 0; i < 3; i++) post(r, typ);
    doorbell(r);
    drain(20000);
  endtask

  // a set offered but not taken and a NOP prefetched behind it keep their cookies
  task automatic test_abort_prefetched();
    int unsigned count_start;
    int unsigned with_cookie;
    set_hold = 1'b1;
    post(0, SHM_DESC_SEARCH);
    post(0, SHM_DESC_NOP);
    post(0, SHM_DESC_SEARCH);
    post(0, SHM_DESC_SEARCH);
    doorbell(0);
    idle_cycles(150);
    count_start = aborted_records;
    with_cookie = aborted_with_cookie;
    start_abort(0);
    wait_abort_done(0);
    set_hold = 1'b0;
    check_eq("prefetched abort records", 64'(aborted_records - count_start), 4);
    check_eq("prefetched records with cookie", 64'(aborted_with_cookie - with_cookie), 2);
    restart_ring(0);
    post(0, SHM_DESC_SEARCH);
    doorbell(0);
    drain(20000);
  endtask

  // reads in flight at the abort, one failing, complete ABORTED with no cookie
  task automatic test_abort_inflight();
    int unsigned count_start;
    int unsigned fetched;
    logic [31:0] data;
    desc_lat_min = 300;
    desc_lat_max = 300;
    fetched = fetch_count[3];
    post(3, SHM_DESC_NOP, 0, 1);
    post(3, SHM_DESC_NOP);
    doorbell(3);
    while (fetch_count[3] < fetched + 2) @(posedge clk);
    count_start = aborted_records;
    start_abort(3);
    wait_abort_done(3);
    check_eq("in-flight reads aborted", 64'(aborted_records - count_start), 2);
    rd_check(ERR_STATUS, 0);
    rd(IRQ_STATUS, data);
    check_eq("no IRQ_STATUS.ERR from an aborted read", 64'(data[1]), 0);
    desc_lat_min = 2;
    desc_lat_max = 20;
    restart_ring(3);
    post(3, SHM_DESC_NOP);
    doorbell(3);
    drain(20000);
  endtask

  // ABORT, restart, RING_CTRL and doorbell writes while an abort is held
  task automatic test_abort_meetings();
    logic [31:0] data;
    search_lat_min = 300;
    search_lat_max = 400;
    for (int i = 0; i < 3; i++) post(1, SHM_DESC_PBCH);
    doorbell(1);
    idle_cycles(60);
    busy_force[1] = 1'b1;
    start_abort(1);
    idle_cycles(10);
    rd_check(ring_reg(1, RING_STAT), 2);
    rd(STATUS, data);
    check_eq("STATUS.IDLE during an abort", 64'(data[0]), 0);
    wr(ring_reg(1, RING_CTRL), 32'h121);
    rd_check(ring_reg(1, RING_CTRL), 32'h21);
    check_eq("priority written during an abort", 64'(ring_prio[1]), 2);
    wr(ring_reg(1, RING_STAT), 1);
    rd_check(ring_reg(1, RING_STAT), 2);
    post(1, SHM_DESC_NOP);
    post(1, SHM_DESC_PBCH);
    doorbell(1);
    rd_check(ring_reg(1, RING_PROD), posted_total[1] & 32'hFFFF);
    idle_cycles(20);
    busy_force[1]  = 1'b0;
    search_lat_min = 1;
    search_lat_max = 40;
    wait_abort_done(1);
    restart_ring(1);
    drain(20000);
    wr(ring_reg(1, RING_CTRL), 1);
  endtask

  // Abort of an idle ring with the ABORT write accepted exactly in cycle n.
  // Reads see the end of it from n + 7, so n + 6 is the last cycle in which
  // a read returns ABORTING 1.
  task automatic idle_abort_at(int r, int unsigned n);
    if (posted[r].size() != 0) fail($sformatf("ring %0d is not idle for the abort", r));
    prepare_abort(r);
    write_at(ring_reg(r, RING_CTRL), ring_ctrl_shadow[r] | 32'h100, n);
  endtask

  task automatic idle_abort_over(int r);
    idle_cycles(20);
    abort_over[r] = 1'b1;
    abort_live_edge[r] = -1;
    restart_ring(r);
  endtask

  // RING_STAT.ABORT_DONE and IRQ_STATUS.ABORT cleared in the cycle in which
  // the end of an idle abort sets them
  task automatic test_abort_done_meets_clear();
    int unsigned n;
    logic [31:0] data;
    int b_ready_was;

    b_ready_was = b_ready_pct;
    b_ready_pct = 100;
    drain(20000);
    wr(IRQ_STATUS, 7);
    wr(IRQ_ENABLE, 4);

    // ABORTING read at n + 6 and the end of the abort at n + 7
    for (int offset = 6; offset <= 7; offset++) begin
      n = cyc + 4;
      irq_rise = 0;
      fork
        idle_abort_at(1, n);
        read_at(ring_reg(1, RING_STAT), n + 32'(offset), data);
      join
      check_eq($sformatf("RING_STAT read %0d cycles after an idle abort", offset), 64'(data),
               (offset == 6) ? 2 : 5);
      idle_cycles(10);
      check_eq("irq_o at the end of an idle abort", 64'(irq_rise), 64'(n + 8));
      idle_abort_over(1);
    end

    // W1C landing before, with and after the hardware set
    for (int offset = 5; offset <= 7; offset++) begin
      n = cyc + 4;
      idle_abort_at(1, n);
      write_at(ring_reg(1, RING_STAT), 32'h4, n + 32'(offset));
      rd_check(ring_reg(1, RING_STAT), (offset == 7) ? 1 : 5);
      idle_abort_over(1);

      n = cyc + 4;
      idle_abort_at(1, n);
      write_at(IRQ_STATUS, 32'h4, n + 32'(offset));
      rd(IRQ_STATUS, data);
      check_eq($sformatf("IRQ_STATUS.ABORT cleared %0d cycles after an idle abort", offset),
               64'(data[2]), (offset == 7) ? 0 : 1);
      idle_abort_over(1);
    end

    wr(IRQ_ENABLE, 0);
    b_ready_pct = b_ready_was;
    post(1, SHM_DESC_NOP);
    doorbell(1);
    drain(20000);
  endtask

  // Restart and ABORT accepted in the last cycle in which ABORTING reads 1,
  // which are ignored, and in the cycle after, in which they act
  task automatic test_abort_boundary();
    int unsigned n;
    logic [31:0] data;
    int b_ready_was;

    b_ready_was = b_ready_pct;
    b_ready_pct = 100;
    drain(20000);
    wr(IRQ_STATUS, 7);
    wr(IRQ_ENABLE, 4);

    for (int offset = 6; offset <= 7; offset++) begin
      // restart
      n = cyc + 4;
      idle_abort_at(1, n);
      if (offset == 7) abort_over[1] = 1'b1;
      fork
        write_at(ring_reg(1, RING_STAT), 32'h1, n + 32'(offset));
        read_at(ring_reg(1, RING_STAT), n + 8, data);
      join
      check_eq($sformatf("RING_STAT after a restart %0d cycles after the ABORT", offset),
               64'(data), (offset == 6) ? 5 : 4);
      post(1, SHM_DESC_NOP);
      doorbell(1);
      idle_cycles(200);
      check_eq($sformatf("ring restarted %0d cycles after the ABORT reads", offset),
               64'(posted[1].size()), (offset == 6) ? 1 : 0);
      idle_abort_over(1);
      drain(20000);

      // second ABORT, then IRQ_STATUS.ABORT of the first cleared at n + 11
      n = cyc + 4;
      idle_abort_at(1, n);
      fork
        begin
          if (offset == 7) prepare_abort(1);
          write_at(ring_reg(1, RING_CTRL), ring_ctrl_shadow[1] | 32'h100, n + 32'(offset));
          write_at(IRQ_STATUS, 32'h4, n + 11);
        end
        read_at(ring_reg(1, RING_STAT), n + 8, data);
      join
      irq_rise = 0;
      check_eq($sformatf("RING_STAT after a second ABORT %0d cycles after the first", offset),
               64'(data), (offset == 6) ? 5 : 7);
      idle_cycles(30);
      check_eq($sformatf("irq_o after a second ABORT %0d cycles after the first", offset),
               64'(irq_rise), (offset == 6) ? 0 : 64'(n + 15));
      idle_abort_over(1);
    end

    wr(IRQ_ENABLE, 0);
    b_ready_pct = b_ready_was;
    drain(20000);
  endtask

  task automatic test_abort_fence();
    int unsigned count_start;
    int unsigned done3;
    // a FENCE waits on a disabled ring, whose abort then lets it complete
    wr(ring_reg(0, RING_CTRL), 0);
    for (int i = 0; i < 3; i++) post(0, SHM_DESC_SEARCH);
    doorbell(0);
    done3 = completed[3];
    post(3, SHM_DESC_FENCE);
    post(3, SHM_DESC_NOP);
    doorbell(3);
    idle_cycles(300);
    check_eq("FENCE waits on the disabled ring", 64'(completed[3]), 64'(done3));
    start_abort(0);
    wait_abort_done(0);
    drain(20000);
    check_eq("FENCE done after the aborted records", 64'(completed[3]), 64'(done3 + 2));
    restart_ring(0);

    // an abort of ring 3 completes its waiting FENCE with ABORTED
    post(0, SHM_DESC_SEARCH);
    doorbell(0);
    post(3, SHM_DESC_FENCE);
    post(3, SHM_DESC_NOP);
    doorbell(3);
    idle_cycles(300);
    count_start = aborted_records;
    done3 = completed[0];
    busy_force[3] = 1'b1;
    start_abort(3);
    // the FENCE becomes met while the abort is held, and still ends ABORTED
    wr(ring_reg(0, RING_CTRL), 1);
    while (completed[0] == done3) @(posedge clk);
    idle_cycles(20);
    busy_force[3] = 1'b0;
    wait_abort_done(3);
    check_eq("waiting FENCE aborted, NOP behind it not", 64'(aborted_records - count_start), 1);
    restart_ring(3);
    drain(20000);
  endtask

  // the abort waits for a disabled or full completion ring and loses nothing
  task automatic test_abort_cpl_blocked();
    int unsigned prior;
    logic [31:0] data;
    wr(CPL_CTRL, 0);
    wr(ring_reg(1, RING_CTRL), 0);
    for (int i = 0; i < 3; i++) post(1, SHM_DESC_NOP);
    doorbell(1);
    prior = committed_total;
    start_abort(1);
    idle_cycles(300);
    rd_check(ring_reg(1, RING_STAT), 2);
    check_eq("no record while the completion ring is disabled", 64'(committed_total), 64'(prior));
    wr(CPL_CTRL, 1);
    wait_abort_done(1);
    restart_ring(1);
    wr(ring_reg(1, RING_CTRL), 1);

    consume();
    wr(CPL_CTRL, 0);
    cpl_log = 1;
    wr(CPL_SIZE, cpl_log);
    wr(CPL_CTRL, 1);
    wr(ring_reg(2, RING_CTRL), 0);
    for (int i = 0; i < 5; i++) post(2, SHM_DESC_UCI);
    doorbell(2);
    prior = committed_total;
    start_abort(2);
    idle_cycles(300);
    rd(ring_reg(2, RING_STAT), data);
    check_eq("abort waits on a full completion ring", 64'(data[1]), 1);
    check_eq("records into a full completion ring", 64'(committed_total - prior), 2);
    wait_abort_done(2);
    restart_ring(2);
    wr(ring_reg(2, RING_CTRL), 1);
    drain(20000);
    wr(CPL_CTRL, 0);
    cpl_log = 4;
    wr(CPL_SIZE, cpl_log);
    wr(CPL_CTRL, 1);
  endtask

  // results sent after the abort took effect are dropped
  task automatic test_abort_late_results();
    int unsigned count_start;
    late_pct = 100;
    search_lat_min = 300;
    search_lat_max = 400;
    enc_lat_min = 300;
    enc_lat_max = 400;
    count_start = late_results;
    for (int r = 0; r < 3; r++) begin
      for (int i = 0; i < 4; i++)
      post(r, (r == 0) ? SHM_DESC_SEARCH : (r == 1) ? SHM_DESC_PBCH : SHM_DESC_UCI);
      doorbell(r);
    end
    idle_cycles(80);
    for (int r = 0; r < 3; r++) start_abort(r);
    for (int r = 0; r < 3; r++) wait_abort_done(r);
    if (late_results == count_start) fail("no late result was sent");
    late_pct = 0;
    search_lat_min = 1;
    search_lat_max = 40;
    enc_lat_min = 1;
    enc_lat_max = 40;
    for (int r = 0; r < 3; r++) restart_ring(r);
    drain(20000);
  endtask

  function automatic bit abort_floor_met();
    return aborts_done >= 20 && aborted_records >= 100 && aborted_with_cookie >= 10;
  endfunction

  // runs at least the given steps and then until the floor is met
  task automatic test_abort_random(int unsigned steps);
    for (int unsigned s = 0; s < steps || !abort_floor_met(); s++) begin
      int r;
      int n;
      r = $urandom_range(3);
      n = $urandom_range(3, 1);
      for (int i = 0; i < n && room(r); i++) begin
        int t;
        logic [7:0] typ;
        t = $urandom_range(9);
        case (r)
          0: typ = (t < 7) ? SHM_DESC_SEARCH : (t < 9) ? SHM_DESC_NOP : SHM_DESC_FENCE;
          1: typ = (t < 7) ? SHM_DESC_PBCH : SHM_DESC_NOP;
          2: typ = (t < 7) ? SHM_DESC_UCI : SHM_DESC_NOP;
          default: typ = (t < 5) ? SHM_DESC_NOP : SHM_DESC_FENCE;
        endcase
        post(r, typ, $urandom_range(9) == 0);
      end
      doorbell(r);
      if ($urandom_range(2) == 0) consume();
      if ($urandom_range(11) == 0) begin
        int a;
        a = $urandom_range(3);
        busy_force[a] = ($urandom_range(1) == 0);
        search_lat_max = $urandom_range(400, 40);
        enc_lat_max = $urandom_range(400, 40);
        desc_lat_max = $urandom_range(100, 20);
        late_pct = ($urandom_range(1) == 0) ? 50 : 0;
        start_abort(a);
        idle_cycles($urandom_range(60));
        busy_force[a] = 1'b0;
        wait_abort_done(a);
        restart_ring(a);
        late_pct = 0;
        search_lat_max = 40;
        enc_lat_max = 40;
        desc_lat_max = 20;
      end
      idle_cycles($urandom_range(30));
    end
    drain(200000);
  endtask

  // ===========================================================================
  // Stop in each cycle of a descriptor fetch
  // ===========================================================================

  // Ring 1 holds two PBCH descriptors in its slots with the first job held.
  // Letting the job go in cycle X frees a slot, whose fetch is decided in
  // cycle G = X + 1 and shown on the port from G + 1. The stop write, kind 0
  // an ABORT, 1 a RING_CTRL.EN clear and 2 a CTRL.EN clear, reaches the
  // register file in cycle K = G + step.
  task automatic stop_trial(int kind, int offset, output int step);
    int unsigned t0;
    int unsigned f0;
    int unsigned cons0;
    logic [31:0] addr;
    logic [31:0] data;

    drain(20000);
    cons0 = posted_total[1];
    f0 = fetch_count[1];
    pbch_hold = 1'b1;
    for (int i = 0; i < 4; i++) post_pbch(864, 100 + i, 8, 32'h3000 + 32'(16 * i));
    doorbell(1);
    while (fetch_count[1] < f0 + 2) @(posedge clk);
    idle_cycles(desc_lat_max + 30);
    if (!pbch_valid) fail("stop test: the first PBCH job is not offered");

    case (kind)
      0: begin
        addr = ring_reg(1, RING_CTRL);
        data = ring_ctrl_shadow[1] | 32'h100;
        prepare_abort(1);
      end
      1: begin
        ring_ctrl_shadow[1] = ring_ctrl_shadow[1] & ~32'h1;
        addr = ring_reg(1, RING_CTRL);
        data = ring_ctrl_shadow[1];
      end
      default: begin
        addr = CTRL;
        data = 0;
      end
    endcase

    t0 = cyc + 12;
    fork
      begin
        while (cyc != t0) @(negedge clk);
        pbch_hold = 1'b0;
      end
      write_at(addr, data, t0 + offset);
    join
    step = int'(stop_accept) - int'(t0) - 1;

    if (kind == 0) begin
      wait_abort_done(1);
      restart_ring(1);
    end else begin
      idle_cycles(desc_lat_max + 40);
      // the reads that reached the bus were taken, the others are read again
      rd_check(ring_reg(1, RING_CONS), (cons0 + fetch_count[1] - f0) & 32'hFFFF);
      if (kind == 1) begin
        ring_ctrl_shadow[1] = ring_ctrl_shadow[1] | 32'h1;
        wr(ring_reg(1, RING_CTRL), ring_ctrl_shadow[1]);
      end else begin
        wr(CTRL, 1);
      end
    end
    drain(20000);
  endtask

  task automatic test_stop_sweep();
    // port hold, wait behind other clients, AR stall
    int cfgs[][3] = '{'{0, 0, 0}, '{1, 0, 0}, '{3, 0, 0}, '{0, 2, 0}, '{0, 0, 2}, '{3, 2, 3}};
    int unsigned seen[3][4];
    int unsigned base[4];
    int unsigned b_ready_was;

    b_ready_was    = b_ready_pct;
    b_ready_pct    = 100;
    pbch_ready_pct = 100;
    desc_lat_min   = 6;
    desc_lat_max   = 6;
    desc_gaps      = 1'b0;
    for (int kind = 0; kind < 3; kind++) begin
      base = '{cancel_port, cancel_pend, cancel_plan, cancel_raised};
      foreach (cfgs[c]) begin
        int span;
        bit placed[int];
        port_hold_fix = cfgs[c][0];
        desc_wait_fix = cfgs[c][1];
        ar_stall_fix = cfgs[c][2];
        span = cfgs[c][0] + cfgs[c][1] + cfgs[c][2] + 6;
        for (int offset = -1; offset <= span + 3; offset++) begin
          int step;
          stop_trial(kind, offset, step);
          placed[step] = 1'b1;
        end
        for (int step = -1; step <= span; step++) begin
          if (!placed.exists(step)) begin
            fail($sformatf(
                 "stop kind %0d, timing %0d/%0d/%0d: step %0d never placed",
                 kind,
                 cfgs[c][0],
                 cfgs[c][1],
                 cfgs[c][2],
                 step
                 ));
          end
        end
      end
      seen[kind] = '{
          cancel_port - base[0],
          cancel_pend - base[1],
          cancel_plan - base[2],
          cancel_raised - base[3]
      };
      $display("stop kind %0d: dropped %0d on the port, %0d waiting, %0d at issue; %0d AR stalled",
               kind, seen[kind][0], seen[kind][1], seen[kind][2], seen[kind][3]);
      for (int k = 0; k < 4; k++) begin
        if (seen[kind][k] == 0) fail($sformatf("stop kind %0d never met fetch case %0d", kind, k));
      end
    end
    port_hold_fix  = -1;
    desc_wait_fix  = -1;
    ar_stall_fix   = -1;
    desc_lat_min   = 2;
    desc_lat_max   = 20;
    desc_gaps      = 1'b1;
    pbch_ready_pct = 70;
    b_ready_pct    = b_ready_was;
  endtask

  // reset with traffic and a held read, then an access in the first cycle
  task automatic test_reset_in_traffic();
    logic [31:0] data;
    // ENG_MOVED holds still from here, so it must read zero after the reset
    moved_directed = 1'b1;
    for (int e = 0; e < NE; e++) begin
      rd(eng_reg(e, ENG_MOVED), data);
      if (data == 0) fail($sformatf("ENG_MOVED of engine %0d is zero before the reset", e));
    end
    for (int r = 0; r < 4; r++) begin
      for (int i = 0; i < 3 && room(r); i++) post(r, (r == 0) ? SHM_DESC_SEARCH : SHM_DESC_NOP);
      doorbell(r);
    end
    lite_req.ar_valid <= 1'b1;
    lite_req.ar.addr  <= CPL_PROD;
    lite_req.r_ready  <= 1'b0;
    idle_cycles(25);
    #2 rst_ni = 1'b0;
    lite_req <= '0;
    idle_cycles(4);
    clear_scoreboard();
    rst_ni <= 1'b1;
    test_first_access();
    test_reset_values();
    for (int e = 0; e < NE; e++) rd_check(eng_reg(e, ENG_MOVED), 0);
    moved_directed = 1'b0;
    setup_rings(4);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    // a falling edge at the start, so the asynchronous reset path is used
    rst_ni   = 1'b1;
    lite_req = '0;
    errors   = 0;
    cyc      = 0;
    clear_scoreboard();
    #1 rst_ni = 1'b0;
    idle_cycles(5);
    rst_ni <= 1'b1;

    $display("[%0d] first access after reset", cyc);
    test_first_access();
    $display("[%0d] reset values", cyc);
    test_reset_values();
    $display("[%0d] read and write", cyc);
    test_read_write();
    test_skew();
    test_read_write_same_cycle();
    test_counters();
    $display("[%0d] engine move counters", cyc);
    test_eng_moved();

    setup_rings(4);
    $display("[%0d] address bits [1:0] set", cyc);
    test_unaligned();
    $display("[%0d] descriptor types", cyc);
    test_types();
    $display("[%0d] prefetch", cyc);
    test_prefetch();
    $display("[%0d] priority", cyc);
    test_priority();
    $display("[%0d] completion ring wrap and full", cyc);
    test_wrap_full();
    $display("[%0d] descriptor read error", cyc);
    test_desc_error();
    $display("[%0d] completion write error", cyc);
    test_cpl_error();
    $display("[%0d] completion ring disabled during a record write", cyc);
    test_cpl_disable_in_write();
    $display("[%0d] fence", cyc);
    test_fence();
    $display("[%0d] coalescing", cyc);
    test_coalescing();
    $display("[%0d] same-cycle set and clear", cyc);
    test_set_beats_clear();
    $display("[%0d] COAL_COUNT lowered below the count", cyc);
    test_coal_count_lowered();
    $display("[%0d] COAL_TIMER lowered below the time waited", cyc);
    test_coal_timer_lowered();
    $display("[%0d] count and timer restart while CPL is set", cyc);
    test_coal_restart_while_set();
    $display("[%0d] disable in flight", cyc);
    test_disable_in_flight();
    $display("[%0d] PBCH and UCI descriptor fields", cyc);
    test_pbch_uci_fields();
    $display("[%0d] results on both ports in one cycle", cyc);
    test_same_cycle_results();
    $display("[%0d] second results dropped", cyc);
    test_duplicate_results();
    $display("[%0d] abort of an idle ring", cyc);
    test_abort_idle();
    $display("[%0d] abort of a disabled ring", cyc);
    test_abort_disabled();
    $display("[%0d] abort of a stopped ring", cyc);
    test_abort_stopped();
    for (int r = 0; r < 3; r++) begin
      $display("[%0d] abort of ring %0d with jobs in its unit", cyc, r);
      test_abort_busy(r);
    end
    $display("[%0d] abort with prefetched descriptors", cyc);
    test_abort_prefetched();
    $display("[%0d] abort with reads in flight", cyc);
    test_abort_inflight();
    $display("[%0d] register writes during an abort", cyc);
    test_abort_meetings();
    $display("[%0d] ABORT_DONE cleared as the abort sets it", cyc);
    test_abort_done_meets_clear();
    $display("[%0d] restart and ABORT at the end of ABORTING", cyc);
    test_abort_boundary();
    $display("[%0d] abort and FENCE", cyc);
    test_abort_fence();
    $display("[%0d] abort behind a blocked completion ring", cyc);
    test_abort_cpl_blocked();
    $display("[%0d] late results during an abort", cyc);
    test_abort_late_results();
    $display("[%0d] random traffic with aborts", cyc);
    test_abort_random(600);
    $display("aborts %0d, aborted records %0d (%0d with cookie)", aborts_done, aborted_records,
             aborted_with_cookie);
    if (!abort_floor_met()) fail("too few aborts to mean anything");
    $display("[%0d] stop in each cycle of a descriptor fetch", cyc);
    test_stop_sweep();
    $display("[%0d] random traffic", cyc);
    test_random(400, 0);
    $display("[%0d] random traffic with errors", cyc);
    test_random(400, 4);
    $display("[%0d] reset in traffic", cyc);
    test_reset_in_traffic();
    test_random(100, 2);
    idle_cycles(20);
    rd_check(STATUS, 1);

    $display("records %0d, fetches %0d, descriptor errors %0d, completion errors %0d",
             records_checked, fetch_total, desc_err_total, cpl_err_seen);
    $display("aborts %0d, aborted records %0d (%0d with cookie), late results %0d, %0d",
             aborts_done, aborted_records, aborted_with_cookie, late_results, same_cycle_results);
    if (records_checked < 1000 || desc_err_total < 3 || cpl_err_seen < 3) begin
      fail("too little traffic to mean anything");
    end
    $display(
        "descriptor reads: %0d on the bus, %0d bound checks, cancelled %0d on the port, %0d waiting, %0d at issue",
        ar_raised_total, bound_checks, cancel_port, cancel_pend, cancel_plan);

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "tb_regs failed");
    end
  end

endmodule
