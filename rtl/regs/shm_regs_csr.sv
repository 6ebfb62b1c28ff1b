// =============================================================================
// shm_regs_csr.sv
// Register file, interrupt coalescing and engine counters
// =============================================================================

module shm_regs_csr
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                                  clk,
    input  logic                                  rst_ni,
    // register access
    input  logic                                  wr_en_i,
    input  logic            [         11:2]       wr_addr_i,
    input  logic            [         31:0]       wr_data_i,
    input  logic            [          3:0]       wr_strb_i,
    output logic                                  wr_err_o,
    input  logic            [         11:2]       rd_addr_i,
    output logic            [         31:0]       rd_data_o,
    output logic                                  rd_err_o,
    // descriptor rings
    output logic            [SHM_RINGS-1:0]       ring_active_o,
    output logic            [SHM_RINGS-1:0][25:0] ring_base_o,
    output logic            [SHM_RINGS-1:0][ 3:0] ring_size_o,
    output logic            [SHM_RINGS-1:0][15:0] ring_prod_o,
    output logic            [SHM_RINGS-1:0][ 1:0] ring_prio_o,
    input  logic            [SHM_RINGS-1:0][15:0] ring_cons_i,
    input  logic            [SHM_RINGS-1:0]       desc_err_i,
    output logic            [SHM_RINGS-1:0]       ring_abort_o,
    output logic            [SHM_RINGS-1:0]       fetch_stop_o,
    input  logic            [SHM_RINGS-1:0]       ring_aborting_i,
    input  logic            [SHM_RINGS-1:0]       ring_abort_done_i,
    // completion ring
    output logic            [         27:0]       cpl_base_o,
    output logic            [          3:0]       cpl_size_o,
    output logic            [         15:0]       cpl_cons_o,
    output logic                                  cpl_active_o,
    input  logic            [         15:0]       cpl_prod_i,
    input  logic                                  cpl_commit_i,
    input  logic                                  cpl_err_i,
    input  logic            [         31:0]       cpl_err_addr_i,
    // status
    input  logic                                  idle_i,
    input  shm_eng_status_t                       eng_status_i     [CFG.num_engines],
    output logic                                  irq_o
);

  localparam int unsigned NE = CFG.num_engines;
  localparam logic [31:0] BlockId = 32'h5348_4D53;
  localparam logic [31:0] VersionWord = {16'd1, 16'd1};
  localparam logic [31:0] BuildWord = {
    12'h0, 4'(CFG.num_paths), 8'(CFG.fg_per_path), 4'h0, 4'(CFG.num_engines)
  };

  // ===========================================================================
  // Address decode
  // ===========================================================================

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegBuild,
    RegCtrl,
    RegStatus,
    RegIrqStatus,
    RegIrqEnable,
    RegCoalCount,
    RegCoalTimer,
    RegErrStatus,
    RegErrAddr,
    RegVersion,
    RegRingBase,
    RegRingSize,
    RegRingProd,
    RegRingCons,
    RegRingCtrl,
    RegRingStat,
    RegCplBase,
    RegCplSize,
    RegCplProd,
    RegCplCons,
    RegCplCtrl,
    RegCplStat,
    RegEngBusy,
    RegEngJobs,
    RegEngEarly,
    RegEngMoved
  } reg_e;

  function automatic reg_e decode(input logic [11:2] addr);
    reg_e sel;
    sel = RegNone;
    unique case (addr[11:8])
      4'h0: begin
        if (addr[7:6] == 2'b00) begin
          case (addr[5:2])
            4'd0:    sel = RegId;
            4'd1:    sel = RegBuild;
            4'd2:    sel = RegCtrl;
            4'd3:    sel = RegStatus;
            4'd4:    sel = RegIrqStatus;
            4'd5:    sel = RegIrqEnable;
            4'd6:    sel = RegCoalCount;
            4'd7:    sel = RegCoalTimer;
            4'd8:    sel = RegErrStatus;
            4'd9:    sel = RegErrAddr;
            4'd10:   sel = RegVersion;
            default: sel = RegNone;
          endcase
        end
      end
      4'h1: begin
        if (!addr[7]) begin
          case (addr[4:2])
            3'd0:    sel = RegRingBase;
            3'd1:    sel = RegRingSize;
            3'd2:    sel = RegRingProd;
            3'd3:    sel = RegRingCons;
            3'd4:    sel = RegRingCtrl;
            3'd5:    sel = RegRingStat;
            default: sel = RegNone;
          endcase
        end
      end
      4'h2: begin
        if (addr[7:5] == 3'b000) begin
          case (addr[4:2])
            3'd0:    sel = RegCplBase;
            3'd1:    sel = RegCplSize;
            3'd2:    sel = RegCplProd;
            3'd3:    sel = RegCplCons;
            3'd4:    sel = RegCplCtrl;
            3'd5:    sel = RegCplStat;
            default: sel = RegNone;
          endcase
        end
      end
      4'h3: begin
        if (32'(addr[7:4]) < NE) begin
          case (addr[3:2])
            2'd0:    sel = RegEngBusy;
            2'd1:    sel = RegEngJobs;
            2'd2:    sel = RegEngEarly;
            2'd3:    sel = RegEngMoved;
          endcase
        end
      end
      default: sel = RegNone;
    endcase
    return sel;
  endfunction

  reg_e                  wr_sel;
  reg_e                  rd_sel;
  logic [SHM_RING_W-1:0] wr_ring;
  logic [SHM_RING_W-1:0] rd_ring;
  logic [ SHM_ENG_W-1:0] rd_eng;
  logic [          31:0] wr_mask;

  assign wr_sel   = wr_en_i ? decode(wr_addr_i) : RegNone;
  assign rd_sel   = decode(rd_addr_i);
  assign wr_ring  = wr_addr_i[6:5];
  assign rd_ring  = rd_addr_i[6:5];
  // one engine has no index, so the decode alone keeps the read in range
  assign rd_eng   = (NE > 1) ? rd_addr_i[4+:SHM_ENG_W] : '0;
  assign wr_err_o = (decode(wr_addr_i) == RegNone);
  assign rd_err_o = (rd_sel == RegNone);

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign wr_mask[8*b+:8] = {8{wr_strb_i[b]}};
  end

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic        ctrl_en_q;
  logic [ 2:0] irq_status_q;
  logic [ 2:0] irq_enable_q;
  logic [15:0] coal_count_q;
  logic [23:0] coal_timer_q;
  logic        err_cpl_wr_q;
  logic [ 3:0] err_desc_q;
  logic [31:0] err_addr_q;

  logic [ 2:0] clear_low;
  logic [ 3:0] clear_desc;
  logic        cpl_event;
  logic        err_event;
  logic        abort_event;

  assign clear_low   = wr_data_i[2:0] & {3{wr_strb_i[0]}};
  assign clear_desc  = wr_data_i[7:4] & {4{wr_strb_i[0]}};
  assign err_event   = (|desc_err_i) | cpl_err_i;
  assign abort_event = |ring_abort_done_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_en_q    <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      coal_count_q <= 16'd1;
      coal_timer_q <= '0;
      err_cpl_wr_q <= 1'b0;
      err_desc_q   <= '0;
      err_addr_q   <= '0;
    end else begin
      if (wr_sel == RegCtrl) begin
        ctrl_en_q <= 1'(merge({31'b0, ctrl_en_q}, wr_data_i, wr_mask));
      end
      if (wr_sel == RegIrqEnable) begin
        irq_enable_q <= 3'(merge({29'b0, irq_enable_q}, wr_data_i, wr_mask));
      end
      if (wr_sel == RegCoalCount) begin
        coal_count_q <= 16'(merge({16'b0, coal_count_q}, wr_data_i, wr_mask));
      end
      if (wr_sel == RegCoalTimer) begin
        coal_timer_q <= 24'(merge({8'b0, coal_timer_q}, wr_data_i, wr_mask));
      end

      // a hardware set wins over a clear in the same cycle
      irq_status_q[0] <= (irq_status_q[0] & ~(wr_sel == RegIrqStatus && clear_low[0])) | cpl_event;
      irq_status_q[1] <= (irq_status_q[1] & ~(wr_sel == RegIrqStatus && clear_low[1])) | err_event;
      irq_status_q[2] <= (irq_status_q[2] & ~(wr_sel == RegIrqStatus && clear_low[2]))
          | abort_event;
      err_cpl_wr_q <= (err_cpl_wr_q & ~(wr_sel == RegErrStatus && clear_low[0])) | cpl_err_i;
      err_desc_q <= (err_desc_q & ~((wr_sel == RegErrStatus) ? clear_desc : 4'h0)) | desc_err_i;

      if (cpl_err_i) begin
        err_addr_q <= cpl_err_addr_i;
      end
    end
  end

  // ===========================================================================
  // Descriptor ring registers
  // ===========================================================================

  logic [SHM_RINGS-1:0][25:0] ring_base_q;
  logic [SHM_RINGS-1:0][ 3:0] ring_size_q;
  logic [SHM_RINGS-1:0][15:0] ring_prod_q;
  logic [SHM_RINGS-1:0]       ring_en_q;
  logic [SHM_RINGS-1:0][ 1:0] ring_prio_q;
  logic [SHM_RINGS-1:0]       ring_stopped_q;
  logic [SHM_RINGS-1:0]       ring_abort_done_q;
  logic [SHM_RINGS-1:0][ 2:0] ring_stat;
  logic                       en_zero;
  logic                       ctrl_clear;

  assign en_zero    = wr_strb_i[0] && !wr_data_i[0];
  assign ctrl_clear = wr_sel == RegCtrl && en_zero && ctrl_en_q;

  for (genvar r = 0; r < SHM_RINGS; r++) begin : g_ring
    logic       write;
    logic [3:0] size_merged;
    logic       restart;
    logic       en_clear;

    assign write           = (wr_ring == SHM_RING_W'(r));
    assign size_merged     = 4'(merge({28'b0, ring_size_q[r]}, wr_data_i, wr_mask));
    // a restart during an abort is ignored, and the abort stops the ring when it ends
    assign restart         = write && wr_sel == RegRingStat && clear_low[0] && !ring_aborting_i[r];

    // ABORT is a write strobe that the ring ignores while an abort runs
    assign ring_abort_o[r] = write && wr_sel == RegRingCtrl && wr_strb_i[1] && wr_data_i[8];
    assign en_clear        = write && wr_sel == RegRingCtrl && en_zero && ring_en_q[r];

    // Fetches of the ring that are not yet on the bus are cancelled in the
    // cycle in which one of these writes reaches the register file.
    assign fetch_stop_o[r] = ring_abort_o[r] || en_clear || ctrl_clear;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_base_q[r]       <= '0;
        ring_size_q[r]       <= 4'd1;
        ring_prod_q[r]       <= '0;
        ring_en_q[r]         <= 1'b0;
        ring_prio_q[r]       <= '0;
        ring_stopped_q[r]    <= 1'b0;
        ring_abort_done_q[r] <= 1'b0;
      end else begin
        if (write && wr_sel == RegRingBase && !ring_en_q[r]) begin
          ring_base_q[r] <= 26'(merge({ring_base_q[r], 6'b0}, wr_data_i, wr_mask) >> 6);
        end
        if (write && wr_sel == RegRingSize && !ring_en_q[r]) begin
          ring_size_q[r] <= (size_merged == 4'd0) ? 4'd1 : size_merged;
        end
        if (write && wr_sel == RegRingProd) begin
          ring_prod_q[r] <= 16'(merge({16'b0, ring_prod_q[r]}, wr_data_i, wr_mask));
        end
        if (write && wr_sel == RegRingCtrl) begin
          {ring_prio_q[r], ring_en_q[r]} <= {
            wr_strb_i[0] ? wr_data_i[5:4] : ring_prio_q[r],
            wr_strb_i[0] ? wr_data_i[0] : ring_en_q[r]
          };
        end

        // a new error in the cycle of a restart leaves the ring stopped
        ring_stopped_q[r] <= (ring_stopped_q[r] & ~restart) | desc_err_i[r] | ring_abort_done_i[r];
        ring_abort_done_q[r] <= (ring_abort_done_q[r] & ~(write && wr_sel == RegRingStat
            && clear_low[2])) | ring_abort_done_i[r];
      end
    end

    assign ring_active_o[r] = ctrl_en_q & ring_en_q[r] & ~ring_stopped_q[r];
    assign ring_stat[r] = {ring_abort_done_q[r], ring_aborting_i[r], ring_stopped_q[r]};
  end

  assign ring_base_o = ring_base_q;
  assign ring_size_o = ring_size_q;
  assign ring_prod_o = ring_prod_q;
  assign ring_prio_o = ring_prio_q;

  // ===========================================================================
  // Completion ring registers
  // ===========================================================================

  logic [27:0] cpl_base_q;
  logic [ 3:0] cpl_size_q;
  logic [15:0] cpl_cons_q;
  logic        cpl_en_q;
  logic        cpl_stopped_q;
  logic [ 3:0] cpl_size_merged;

  assign cpl_size_merged = 4'(merge({28'b0, cpl_size_q}, wr_data_i, wr_mask));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_base_q    <= '0;
      cpl_size_q    <= 4'd1;
      cpl_cons_q    <= '0;
      cpl_en_q      <= 1'b0;
      cpl_stopped_q <= 1'b0;
    end else begin
      if (wr_sel == RegCplBase && !cpl_en_q) begin
        cpl_base_q <= 28'(merge({cpl_base_q, 4'b0}, wr_data_i, wr_mask) >> 4);
      end
      if (wr_sel == RegCplSize && !cpl_en_q) begin
        cpl_size_q <= (cpl_size_merged == 4'd0) ? 4'd1 : cpl_size_merged;
      end
      if (wr_sel == RegCplCons) begin
        cpl_cons_q <= 16'(merge({16'b0, cpl_cons_q}, wr_data_i, wr_mask));
      end
      if (wr_sel == RegCplCtrl && wr_strb_i[0]) begin
        cpl_en_q <= wr_data_i[0];
      end
      cpl_stopped_q <= (cpl_stopped_q & ~(wr_sel == RegCplStat && clear_low[0])) | cpl_err_i;
    end
  end

  assign cpl_base_o   = cpl_base_q;
  assign cpl_size_o   = cpl_size_q;
  assign cpl_cons_o   = cpl_cons_q;
  assign cpl_active_o = cpl_en_q & ~cpl_stopped_q;

  // ===========================================================================
  // Interrupt coalescing
  // ===========================================================================

  logic [15:0] coal_pending_q;
  logic        coal_armed_q;
  logic [23:0] coal_elapsed_q;
  logic [15:0] coal_limit;
  logic        count_fire;
  logic        timer_fire;

  assign coal_limit = (coal_count_q == 16'd0) ? 16'd1 : coal_count_q;
  // a count lowered below the pending completions fires without a new one
  assign count_fire = (cpl_commit_i && (coal_pending_q >= coal_limit - 16'd1))
      || ((coal_pending_q != 16'd0) && (coal_pending_q >= coal_limit));
  assign timer_fire = coal_armed_q && (coal_timer_q != 24'd0) && (coal_elapsed_q >= coal_timer_q);
  assign cpl_event  = count_fire | timer_fire;

  // The timer starts at 1 in the cycle after the oldest completion commits, so
  // CPL is set exactly COAL_TIMER cycles after that commit.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      coal_pending_q <= '0;
      coal_armed_q   <= 1'b0;
      coal_elapsed_q <= '0;
    end else if (cpl_event) begin
      coal_pending_q <= '0;
      coal_armed_q   <= 1'b0;
      coal_elapsed_q <= '0;
    end else begin
      if (cpl_commit_i) begin
        coal_pending_q <= coal_pending_q + 16'd1;
      end
      if (cpl_commit_i && !coal_armed_q) begin
        coal_armed_q   <= 1'b1;
        coal_elapsed_q <= 24'd1;
      end else if (coal_armed_q && coal_elapsed_q != '1) begin
        coal_elapsed_q <= coal_elapsed_q + 24'd1;
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ===========================================================================
  // Engine counters
  // ===========================================================================

  logic [NE-1:0][31:0] eng_busy_q;
  logic [NE-1:0][31:0] eng_jobs_q;
  logic [NE-1:0][31:0] eng_early_q;
  logic [NE-1:0][31:0] eng_moved_q;

  for (genvar e = 0; e < NE; e++) begin : g_eng
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        eng_busy_q[e]  <= '0;
        eng_jobs_q[e]  <= '0;
        eng_early_q[e] <= '0;
        eng_moved_q[e] <= '0;
      end else begin
        eng_busy_q[e]  <= eng_busy_q[e] + 32'(eng_status_i[e].active);
        eng_jobs_q[e]  <= eng_jobs_q[e] + 32'(eng_status_i[e].job_done);
        eng_early_q[e] <= eng_early_q[e] + 32'(eng_status_i[e].early_exit);
        eng_moved_q[e] <= eng_moved_q[e] + 32'(eng_status_i[e].moved);
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  always_comb begin
    rd_data_o = '0;
    unique case (rd_sel)
      RegId:        rd_data_o = BlockId;
      RegBuild:     rd_data_o = BuildWord;
      RegCtrl:      rd_data_o = {31'b0, ctrl_en_q};
      RegStatus:    rd_data_o = {31'b0, idle_i};
      RegIrqStatus: rd_data_o = {29'b0, irq_status_q};
      RegIrqEnable: rd_data_o = {29'b0, irq_enable_q};
      RegCoalCount: rd_data_o = {16'b0, coal_count_q};
      RegCoalTimer: rd_data_o = {8'b0, coal_timer_q};
      RegErrStatus: rd_data_o = {24'b0, err_desc_q, 3'b0, err_cpl_wr_q};
      RegErrAddr:   rd_data_o = err_addr_q;
      RegVersion:   rd_data_o = VersionWord;
      RegRingBase:  rd_data_o = {ring_base_q[rd_ring], 6'b0};
      RegRingSize:  rd_data_o = {28'b0, ring_size_q[rd_ring]};
      RegRingProd:  rd_data_o = {16'b0, ring_prod_q[rd_ring]};
      RegRingCons:  rd_data_o = {16'b0, ring_cons_i[rd_ring]};
      RegRingCtrl:  rd_data_o = {26'b0, ring_prio_q[rd_ring], 3'b0, ring_en_q[rd_ring]};
      RegRingStat:  rd_data_o = {29'b0, ring_stat[rd_ring]};
      RegCplBase:   rd_data_o = {cpl_base_q, 4'b0};
      RegCplSize:   rd_data_o = {28'b0, cpl_size_q};
      RegCplProd:   rd_data_o = {16'b0, cpl_prod_i};
      RegCplCons:   rd_data_o = {16'b0, cpl_cons_q};
      RegCplCtrl:   rd_data_o = {31'b0, cpl_en_q};
      RegCplStat:   rd_data_o = {31'b0, cpl_stopped_q};
      RegEngBusy:   rd_data_o = eng_busy_q[rd_eng];
      RegEngJobs:   rd_data_o = eng_jobs_q[rd_eng];
      RegEngEarly:  rd_data_o = eng_early_q[rd_eng];
      RegEngMoved:  rd_data_o = eng_moved_q[rd_eng];
      default:      rd_data_o = '0;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ring_size_nonzero :
  assert property (@(posedge clk) disable iff (!rst_ni) ring_size_q[0] != 4'd0 &&
      ring_size_q[1] != 4'd0 && ring_size_q[2] != 4'd0 && ring_size_q[3] != 4'd0);

  cpl_size_nonzero :
  assert property (@(posedge clk) disable iff (!rst_ni) cpl_size_q != 4'd0);

  irq_level :
  assert property (@(posedge clk) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q));
`endif

endmodule
