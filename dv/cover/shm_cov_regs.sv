// =============================================================================
// shm_cov_regs.sv
// Cover points of registers, rings and completions
// =============================================================================

module shm_cov_regs
  import shm_pkg::*;
#(
    parameter int unsigned NE = 2
) (
    input logic                                   clk,
    input logic                                   rst_ni,
    input logic                                   wr_en,
    input logic            [ 11:2]                wr_addr,
    input logic            [ 31:0]                wr_data,
    input logic            [  3:0]                wr_strb,
    input logic                                   rd_en,
    input logic            [ 11:2]                rd_addr,
    input logic                                   aw_take,
    input logic                                   w_take,
    input logic                                   aw_held,
    input logic                                   w_held,
    input logic                                   ctrl_en,
    input logic            [ 15:0]                coal_count,
    input logic            [ 15:0]                cpl_counted,
    input logic                                   cpl_en,
    input logic                                   cpl_writing,
    input logic                                   cpl_event,
    input logic                                   err_event,
    input logic                                   abort_event,
    input logic            [SHM_RINGS-1:0]        desc_err,
    input logic                                   cpl_err,
    input logic            [SHM_RINGS-1:0]        aborting,
    input logic            [SHM_RINGS-1:0]        abort_done,
    input logic            [SHM_RINGS-1:0]        fetch_valid,
    input logic            [SHM_RINGS-1:0]        top_req,
    input logic            [SHM_RINGS-1:0]        arb_req,
    input logic            [SHM_RINGS-1:0]        reads_out,
    input logic                                   cpl_full,
    input logic            [SHM_RINGS-1:0]        head_valid,
    input logic            [SHM_RINGS-1:0][127:0] head_record,
    input logic            [SHM_RINGS-1:0]        head_pop,
    input logic                                   pbch_proc,
    input logic            [  7:0]                pbch_lmax,
    input shm_eng_status_t                        eng_status [NE]
);

  // ===========================================================================
  // Register accesses by byte address
  // ===========================================================================

  logic [11:0] wr_byte;
  logic [11:0] rd_byte;

  assign wr_byte = {wr_addr, 2'b00};
  assign rd_byte = {rd_addr, 2'b00};

  function automatic logic ring_write(logic [11:0] address, logic [4:0] offset, logic [SHM_RINGS-1:0] mask);
    for (int r = 0; r < SHM_RINGS; r++) begin
      if (mask[r] && address == 12'h100 + 12'(32 * r) + 12'(offset)) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic        counter_step;
  logic [15:0] coal_written;
  logic [15:0] coal_limit;

  assign coal_written = {
    wr_strb[1] ? wr_data[15:8] : coal_count[15:8], wr_strb[0] ? wr_data[7:0] : coal_count[7:0]
  };
  assign coal_limit   = (coal_written == 16'd0) ? 16'd1 : coal_written;

  always_comb begin
    counter_step = 1'b0;
    for (int e = 0; e < NE; e++) begin
      if (rd_byte[11:5] == 7'h18 && 32'(rd_byte[4]) == e) begin
        case (rd_byte[3:2])
          2'd0: counter_step = eng_status[e].active;
          2'd1: counter_step = eng_status[e].job_done;
          2'd2: counter_step = eng_status[e].early_exit;
          default: counter_step = eng_status[e].moved;
        endcase
      end
    end
  end

  // ===========================================================================
  // Same-cycle meetings of the register map
  // ===========================================================================

  prod_write_meets_fetch :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && ring_write(wr_byte, 5'h08, fetch_valid));

  irq_clear_meets_set :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_byte == 12'h010 && wr_strb[0]
      && |(wr_data[2:0] & {abort_event, err_event, cpl_event}));

  err_clear_meets_set :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_byte == 12'h020 && wr_strb[0]
      && ((wr_data[0] && cpl_err) || |(wr_data[7:4] & desc_err)));

  abort_done_clear_meets_set :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_strb[0] && wr_data[2] && ring_write(wr_byte, 5'h14, abort_done));

  ring_restart_meets_error :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_strb[0] && wr_data[0] && ring_write(wr_byte, 5'h14, desc_err));

  cpl_restart_meets_error :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_byte == 12'h214 && wr_strb[0] && wr_data[0] && cpl_err);

  cpl_cons_meets_full :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_byte == 12'h20C && cpl_full && head_valid != '0);

  // no commit in the same cycle, so that the write alone sets CPL
  coal_count_lowered_to_count :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_byte == 12'h018 && !cpl_event && cpl_counted != 16'd0
      && coal_limit <= cpl_counted);

  read_meets_write :
  cover property (@(posedge clk) disable iff (!rst_ni) wr_en && rd_en && wr_addr == rd_addr);

  counter_read_meets_step :
  cover property (@(posedge clk) disable iff (!rst_ni) rd_en && counter_step);

  aw_before_w :
  cover property (@(posedge clk) disable iff (!rst_ni) aw_take && !w_take && !w_held);

  w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_ni) w_take && !aw_take && !aw_held);

  aw_with_w :
  cover property (@(posedge clk) disable iff (!rst_ni) aw_take && w_take);

  ctrl_en_clear_meets_read :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_byte == 12'h008 && wr_strb[0] && !wr_data[0] && ctrl_en && reads_out != '0);

  ring_en_clear_meets_read :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_strb[0] && !wr_data[0] && ring_write(wr_byte, 5'h10, reads_out));

  cpl_en_clear_meets_write :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_byte == 12'h210 && wr_strb[0] && !wr_data[0] && cpl_en && cpl_writing);

  abort_meets_aborting :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_strb[1] && wr_data[8] && ring_write(wr_byte, 5'h10, aborting));

  restart_meets_aborting :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && wr_strb[0] && wr_data[0] && ring_write(wr_byte, 5'h14, aborting));

  prod_write_meets_aborting :
  cover property (@(posedge clk) disable iff (!rst_ni)
      wr_en && ring_write(wr_byte, 5'h08, aborting));

  // ===========================================================================
  // Fetch priority, completion ring full, L_max
  // ===========================================================================

  fetch_priority_tie :
  cover property (@(posedge clk) disable iff (!rst_ni) arb_req != '0 && $countones(top_req) >= 2);

  cpl_ring_full :
  cover property (@(posedge clk) disable iff (!rst_ni) cpl_full && head_valid != '0);

  pbch_lmax_4 :
  cover property (@(posedge clk) disable iff (!rst_ni) pbch_proc && pbch_lmax == 8'd4);

  pbch_lmax_8 :
  cover property (@(posedge clk) disable iff (!rst_ni) pbch_proc && pbch_lmax == 8'd8);

  pbch_lmax_64 :
  cover property (@(posedge clk) disable iff (!rst_ni) pbch_proc && pbch_lmax == 8'd64);

  // ===========================================================================
  // Completion status on every ring
  // ===========================================================================

  covergroup cg_status with function sample (logic [SHM_RING_W-1:0] ring, logic [7:0] status);
    cpl_status: coverpoint {ring, status} {
      bins search_ok = {{2'd0, SHM_ST_OK}};
      bins search_overflow = {{2'd0, SHM_ST_OVERFLOW}};
      bins search_param_err = {{2'd0, SHM_ST_PARAM_ERR}};
      bins search_desc_err = {{2'd0, SHM_ST_DESC_ERR}};
      bins search_read_err = {{2'd0, SHM_ST_READ_ERR}};
      bins search_write_err = {{2'd0, SHM_ST_WRITE_ERR}};
      bins search_aborted = {{2'd0, SHM_ST_ABORTED}};
      bins pbch_ok = {{2'd1, SHM_ST_OK}};
      bins pbch_param_err = {{2'd1, SHM_ST_PARAM_ERR}};
      bins pbch_desc_err = {{2'd1, SHM_ST_DESC_ERR}};
      bins pbch_read_err = {{2'd1, SHM_ST_READ_ERR}};
      bins pbch_write_err = {{2'd1, SHM_ST_WRITE_ERR}};
      bins pbch_aborted = {{2'd1, SHM_ST_ABORTED}};
      bins uci_ok = {{2'd2, SHM_ST_OK}};
      bins uci_param_err = {{2'd2, SHM_ST_PARAM_ERR}};
      bins uci_desc_err = {{2'd2, SHM_ST_DESC_ERR}};
      bins uci_read_err = {{2'd2, SHM_ST_READ_ERR}};
      bins uci_write_err = {{2'd2, SHM_ST_WRITE_ERR}};
      bins uci_aborted = {{2'd2, SHM_ST_ABORTED}};
      bins maint_ok = {{2'd3, SHM_ST_OK}};
      bins maint_param_err = {{2'd3, SHM_ST_PARAM_ERR}};
      bins maint_desc_err = {{2'd3, SHM_ST_DESC_ERR}};
      bins maint_aborted = {{2'd3, SHM_ST_ABORTED}};
    }
  endgroup

  cg_status status_cg = new;

  always_ff @(posedge clk) begin
    if (rst_ni) begin
      for (int r = 0; r < SHM_RINGS; r++) begin
        if (head_pop[r]) begin
          status_cg.sample(SHM_RING_W'(r), head_record[r][71:64]);
        end
      end
    end
  end

endmodule

bind shm_regs shm_cov_regs #(
    .NE(CFG.num_engines)
) u_cover (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .wr_en      (wr_en),
    .wr_addr    (wr_addr),
    .wr_data    (wr_data),
    .wr_strb    (wr_strb),
    .rd_en      (rd_en),
    .rd_addr    (rd_addr),
    .aw_take    (u_lite.aw_take),
    .w_take     (u_lite.w_take),
    .aw_held    (u_lite.aw_held_q),
    .w_held     (u_lite.w_held_q),
    .ctrl_en    (u_csr.ctrl_en_q),
    .coal_count (u_csr.coal_count_q),
    .cpl_counted(u_csr.coal_pending_q),
    .cpl_en     (u_csr.cpl_en_q),
    .cpl_writing(!cplw_idle),
    .cpl_event  (u_csr.cpl_event),
    .err_event  (u_csr.err_event),
    .abort_event(u_csr.abort_event),
    .desc_err   (desc_err),
    .cpl_err    (cpl_err),
    .aborting   (aborting),
    .abort_done (abort_done),
    .fetch_valid(fetch_valid),
    .top_req    (u_fetch.top_req),
    .arb_req    (u_fetch.arb_req),
    .reads_out  ({
        g_ring[3].u_ring.reads_out,
        g_ring[2].u_ring.reads_out,
        g_ring[1].u_ring.reads_out,
        g_ring[0].u_ring.reads_out
    }),
    .cpl_full   (u_cplw.full),
    .head_valid (head_valid),
    .head_record(head_record),
    .head_pop   (head_pop),
    .pbch_proc  (g_ring[1].u_ring.proc_job && g_ring[1].u_ring.job_ready_i),
    .pbch_lmax  (g_ring[1].u_ring.u_desc.g_pbch.lmax),
    .eng_status (eng_status_i)
);
