// =============================================================================
// tb_dma_axi_mem.sv
// AXI4 slave memory model with stalls and errors
// =============================================================================

// Testbench bookkeeping (counts, queues, expected values and model state) is
// updated with blocking assignments in clocked processes.
/* verilator lint_off BLKSEQ */

// Testbench helpers keep values in int and whole-word variables and read
// only the bits that matter.
/* verilator lint_off UNUSEDSIGNAL */

module tb_dma_axi_mem
  import shm_pkg::*;
  import tb_dma_pkg::*;
#(
    parameter int unsigned READ_BURSTS  = 8,
    parameter int unsigned WRITE_BURSTS = 8
) (
    input  logic         clk,
    input  logic         rst_ni,
    input  int unsigned  ready_pct_i,
    input  int unsigned  valid_pct_i,
    input  int unsigned  latency_max_i,
    input  logic         aw_wait_w_i,
    input  shm_axi_req_t axi_req_i,
    output shm_axi_rsp_t axi_rsp_o,
    output int unsigned  errors_o,
    output int unsigned  reads_open_max_o,
    output int unsigned  reads_open_o,
    output int unsigned  writes_open_o,
    output int unsigned  w_early_o
);

  localparam int unsigned Ids = 2 ** SHM_AXI_ID_W;

  typedef struct {
    logic [31:0] addr;
    int unsigned len;
    int unsigned beat;
    int unsigned id;
    longint      due;
  } burst_t;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } bresp_t;

  burst_t             rd_q        [Ids] [$];
  burst_t             aw_q        [  $];
  shm_axi_w_t         w_buf       [  $];
  bresp_t             b_q         [Ids] [$];
  logic         [1:0] w_resp;
  longint             now;
  int unsigned        errors;
  int unsigned        reads_open;
  int unsigned        writes_open;

  shm_axi_req_t       prev_req;
  shm_axi_rsp_t       prev_rsp;

  assign errors_o      = errors;
  assign reads_open_o  = reads_open;
  assign writes_open_o = writes_open;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR %0t axi_mem: %s", $time, msg);
  endtask

  function automatic bit chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // ===========================================================================
  // Address checks
  // ===========================================================================

  // LLR reads run to 64 beats inside 1 KB, every other burst to 16 beats
  // inside 256 bytes
  task automatic check_ax(input string name, input shm_axi_ax_t ax);
    int unsigned block;
    block = (name == "AR" && ax.id == SHM_AXI_ID_W'(SHM_RD_LLR)) ? 1024 : 256;
    if ((32'(ax.len) + 1) * 16 > block) begin
      fail($sformatf("%s id %0d len %0d over %0d beats", name, ax.id, ax.len, block / 16));
    end
    if (32'(ax.addr) % block + (32'(ax.len) + 1) * 16 > block) begin
      fail($sformatf("%s id %0d %h len %0d crosses a %0d-byte boundary", name, ax.id, ax.addr,
                     ax.len, block));
    end
    if (ax.size != 3'd4) fail($sformatf("%s size %0d", name, ax.size));
    if (ax.burst != SHM_AXI_INCR) fail($sformatf("%s burst type %0d", name, ax.burst));
    if (ax.addr[3:0] != 4'h0) fail($sformatf("%s address %h not beat aligned", name, ax.addr));
    if (ax.cache != 4'b0011 || ax.prot != 3'b000 || ax.lock || ax.qos != 4'h0) begin
      fail($sformatf("%s attributes", name));
    end
    if (ax.id >= SHM_AXI_ID_W'(4)) fail($sformatf("%s id %0d", name, ax.id));
    if (({20'h0, ax.addr[11:0]} + (32'(ax.len) + 1) * 16) > 32'd4096) begin
      fail($sformatf("%s %h len %0d crosses 4 KB", name, ax.addr, ax.len));
    end
  endtask

  // ===========================================================================
  // Channel model
  // ===========================================================================

  int unsigned pick [$];
  int          r_id;

  always @(posedge clk) begin
    if (!rst_ni) begin
      for (int i = 0; i < Ids; i++) begin
        rd_q[i].delete();
        b_q[i].delete();
      end
      aw_q.delete();
      w_buf.delete();
      axi_rsp_o <= '0;
      reads_open  = 0;
      writes_open = 0;
      w_resp      = 2'b00;
      r_id        = -1;
      prev_req    = '0;
      prev_rsp    = '0;
      if (axi_req_i != '0) fail("AXI request outputs not low in reset");
    end else begin
      now++;

      // handshakes stay put until accepted
      if (prev_req.ar_valid && !prev_rsp.ar_ready
          && (!axi_req_i.ar_valid || axi_req_i.ar != prev_req.ar)) begin
        fail("AR changed before AR ready");
      end
      if (prev_req.aw_valid && !prev_rsp.aw_ready
          && (!axi_req_i.aw_valid || axi_req_i.aw != prev_req.aw)) begin
        fail("AW changed before AW ready");
      end
      if (prev_req.w_valid && !prev_rsp.w_ready
          && (!axi_req_i.w_valid || axi_req_i.w != prev_req.w)) begin
        fail("W changed before W ready");
      end
      if (reads_open != 0 && !axi_req_i.r_ready) fail("R ready low with reads open");

      // AR
      if (axi_req_i.ar_valid && axi_rsp_o.ar_ready) begin
        check_ax("AR", axi_req_i.ar);
        rd_q[axi_req_i.ar.id].push_back('{addr: axi_req_i.ar.addr, len: 32'(axi_req_i.ar.len),
                                        beat: 0, id: 32'(axi_req_i.ar.id),
                                        due: now + longint'($urandom_range(latency_max_i, 1))});
        reads_open++;
        if (reads_open > READ_BURSTS) fail($sformatf("%0d reads open", reads_open));
        if (reads_open > reads_open_max_o) reads_open_max_o <= reads_open;
      end

      // R
      if (axi_rsp_o.r_valid && axi_req_i.r_ready) begin
        rd_q[r_id][0].beat++;
        if (axi_rsp_o.r.last) begin
          void'(rd_q[r_id].pop_front());
          reads_open--;
        end
        r_id = -1;
      end
      if (!axi_rsp_o.r_valid || axi_req_i.r_ready) begin
        // mostly stay on one burst, sometimes interleave across IDs
        if (r_id < 0 || rd_q[r_id].size() == 0 || chance(30)) begin
          pick.delete();
          for (int i = 0; i < Ids; i++) begin
            if (rd_q[i].size() != 0 && rd_q[i][0].due <= now) pick.push_back(i);
          end
          r_id = (pick.size() != 0) ? int'(pick[$urandom%pick.size()]) : -1;
        end
        if (r_id >= 0 && chance(valid_pct_i)) begin
          logic [31:0] beat_addr;
          beat_addr = rd_q[r_id][0].addr + 32'(rd_q[r_id][0].beat) * 16;
          axi_rsp_o.r_valid <= 1'b1;
          axi_rsp_o.r.id    <= SHM_AXI_ID_W'(r_id);
          axi_rsp_o.r.last  <= rd_q[r_id][0].beat == rd_q[r_id][0].len;
          axi_rsp_o.r.resp  <= rd_resp(beat_addr);
          for (int b = 0; b < 16; b++) begin
            axi_rsp_o.r.data[8*b+:8] <= rd_byte(beat_addr + 32'(b));
          end
        end else begin
          axi_rsp_o.r_valid <= 1'b0;
          axi_rsp_o.r       <= '0;
        end
      end

      // AW
      if (axi_req_i.aw_valid && axi_rsp_o.aw_ready) begin
        check_ax("AW", axi_req_i.aw);
        aw_q.push_back('{addr: axi_req_i.aw.addr, len: 32'(axi_req_i.aw.len), beat: 0,
                       id: 32'(axi_req_i.aw.id), due: 0});
        writes_open++;
        if (writes_open > WRITE_BURSTS) fail($sformatf("%0d writes open", writes_open));
      end

      // W, which may arrive ahead of its AW
      if (axi_req_i.w_valid && axi_rsp_o.w_ready) begin
        if (aw_q.size() == 0) w_early_o <= w_early_o + 1;
        w_buf.push_back(axi_req_i.w);
      end
      while (aw_q.size() != 0 && w_buf.size() != 0) begin
        shm_axi_w_t w;
        logic [31:0] beat_addr;
        logic [31:0] byte_addr;
        int unsigned id;
        w         = w_buf.pop_front();
        id        = aw_q[0].id;
        beat_addr = aw_q[0].addr + aw_q[0].beat * 16;
        if (w.last != (aw_q[0].beat == aw_q[0].len)) begin
          fail($sformatf("WLAST %0d on beat %0d", w.last, aw_q[0].beat));
        end
        w_resp = wr_resp(beat_addr);
        for (int b = 0; b < 16; b++) begin
          byte_addr = beat_addr + 32'(b);
          if (w.strb[b]) begin
            if (!wr_expect.exists(byte_addr)) begin
              fail($sformatf("stray write to %h", byte_addr));
            end else if (wr_expect[byte_addr] != w.data[8*b+:8]) begin
              fail($sformatf("write %h data %h", byte_addr, w.data[8*b+:8]));
            end
            if (w_resp == 2'b00) wr_mem[byte_addr] = w.data[8*b+:8];
          end
        end
        aw_q[0].beat++;
        if (w.last) begin
          b_q[id].push_back('{resp: w_resp, due: now + longint'($urandom_range(latency_max_i, 1))
                            });
          void'(aw_q.pop_front());
        end
      end

      // B
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) begin
        void'(b_q[axi_rsp_o.b.id].pop_front());
        if (writes_open == 0) fail("B with no write open");
        else writes_open--;
      end
      if (!axi_rsp_o.b_valid || axi_req_i.b_ready) begin
        pick.delete();
        for (int i = 0; i < Ids; i++) begin
          if (b_q[i].size() != 0 && b_q[i][0].due <= now) pick.push_back(i);
        end
        if (pick.size() != 0 && chance(valid_pct_i)) begin
          int unsigned id;
          id = pick[$urandom%pick.size()];
          axi_rsp_o.b_valid <= 1'b1;
          axi_rsp_o.b.id    <= SHM_AXI_ID_W'(id);
          axi_rsp_o.b.resp  <= b_q[id][0].resp;
        end else begin
          axi_rsp_o.b_valid <= 1'b0;
          axi_rsp_o.b       <= '0;
        end
      end

      axi_rsp_o.ar_ready <= chance(ready_pct_i);
      // in this mode an AW is only taken once W data waits for it
      axi_rsp_o.aw_ready <= chance(ready_pct_i) && (!aw_wait_w_i || w_buf.size() != 0);
      axi_rsp_o.w_ready  <= chance(ready_pct_i);

      prev_req = axi_req_i;
      prev_rsp = axi_rsp_o;
    end
  end

  initial begin
    errors           = 0;
    now              = 0;
    reads_open_max_o = 0;
    w_early_o        = 0;
  end

endmodule
