// =============================================================================
// shm_scl_llr.sv
// RAM-held LLR stages with lazy-copy pointer table
// =============================================================================

module shm_scl_llr
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                                                       clk,
    input  logic                                                       rst_ni,
    input  logic                                                       init_i,
    input  logic                                                       rd_valid_i,
    input  logic [SHM_N_LOG_W-1:0]                                     rd_stage_i,
    // rows are counted in the controller's width, the large build uses fewer bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            5:0]                                     rd_row_i,
    input  logic                                                       claim_i,
    input  logic [SHM_N_LOG_W-1:0]                                     claim_stage_i,
    input  logic [SHM_N_LOG_W-1:0]                                     ex_stage_i,
    output logic [  SHM_PATHS-1:0][CFG.fg_per_path-1:0][SHM_LLR_W-1:0] lower_o,
    output logic [  SHM_PATHS-1:0][CFG.fg_per_path-1:0][SHM_LLR_W-1:0] upper_o,
    input  logic                                                       wr_valid_i,
    input  logic [SHM_N_LOG_W-1:0]                                     wr_stage_i,
    input  logic [            5:0]                                     wr_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  SHM_PATHS-1:0][CFG.fg_per_path-1:0][SHM_LLR_W-1:0] wr_data_i,
    input  logic [  SHM_PATHS-1:0]                                     live_i,
    input  logic                                                       apply_i,
    input  logic [  SHM_PATHS-1:0][                2:0]                parent_i
);

  localparam int unsigned NP = SHM_PATHS;
  localparam int unsigned P = CFG.fg_per_path;
  localparam int unsigned PLog = $clog2(P);
  localparam int unsigned FirstRam = PLog + 2;
  localparam int unsigned LastRam = CFG.dec_n_log_max - 1;
  localparam int unsigned RamN = LastRam - FirstRam + 1;
  localparam int unsigned Depth = (1 << (LastRam - PLog)) - 2;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Width = NP * P * SHM_LLR_W;

  typedef logic [P-1:0][SHM_LLR_W-1:0] row_t;

  // first row of a stage in either half
  function automatic logic [AddrW-1:0] stage_base(input logic [SHM_N_LOG_W-1:0] stage);
    return AddrW'((1 << (stage - 1'b1)) >> PLog) - AddrW'(2);
  endfunction

  // ===========================================================================
  // Pointer table
  // ===========================================================================

  logic [NP-1:0][RamN-1:0][2:0] ptr_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NP; p++) begin
        for (int s = 0; s < RamN; s++) begin
          ptr_q[p][s] <= 3'(p);
        end
      end
    end else if (init_i) begin
      for (int p = 0; p < NP; p++) begin
        for (int s = 0; s < RamN; s++) begin
          ptr_q[p][s] <= 3'(p);
        end
      end
    end else if (apply_i) begin
      for (int r = 0; r < NP; r++) begin
        ptr_q[r] <= ptr_q[parent_i[r]];
      end
    end else if (claim_i) begin
      // Every path is pointed at its own bank when the operation that
      // overwrites the stage starts, before its first write, so that no live
      // path still reads a bank that another path is about to overwrite.
      for (int p = 0; p < NP; p++) begin
        for (int s = 0; s < RamN; s++) begin
          if (int'(claim_stage_i) == FirstRam + s) begin
            ptr_q[p][s] <= 3'(p);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Lower and upper node halves
  // ===========================================================================

  logic [AddrW-1:0] rd_addr;
  logic [AddrW-1:0] wr_addr;
  logic             wr_upper;
  logic [AddrW-1:0] wr_rows;
  logic [Width-1:0] rd_lower;
  logic [Width-1:0] rd_upper;
  logic             rd_valid_q;

  assign rd_addr  = stage_base(rd_stage_i) + AddrW'(rd_row_i);
  assign wr_rows  = AddrW'((1 << (wr_stage_i - 1'b1)) >> PLog);
  assign wr_upper = AddrW'(wr_row_i) >= wr_rows;
  assign wr_addr  = stage_base(wr_stage_i) + AddrW'(wr_row_i) - (wr_upper ? wr_rows : '0);

  shm_ram_1r1w #(
      .DEPTH (Depth),
      .WIDTH (Width),
      .MASK_W(NP)
  ) u_lower (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_valid_i && !wr_upper),
      .wr_addr_i(wr_addr),
      .wr_mask_i(live_i),
      .wr_data_i(wr_data_i),
      .rd_en_i  (rd_valid_i),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_lower)
  );

  shm_ram_1r1w #(
      .DEPTH (Depth),
      .WIDTH (Width),
      .MASK_W(NP)
  ) u_upper (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_valid_i && wr_upper),
      .wr_addr_i(wr_addr),
      .wr_mask_i(live_i),
      .wr_data_i(wr_data_i),
      .rd_en_i  (rd_valid_i),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_upper)
  );

  // ===========================================================================
  // Read crossbar
  // ===========================================================================

  // The RAM output is registered before the crossbar to keep the bank
  // select and the f/g row in one cycle.
  row_t [NP-1:0] lower_q;
  row_t [NP-1:0] upper_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      lower_q <= rd_lower;
      upper_q <= rd_upper;
    end
  end

  always_comb begin
    for (int l = 0; l < NP; l++) begin
      lower_o[l] = '0;
      upper_o[l] = '0;
      for (int s = 0; s < RamN; s++) begin
        if (int'(ex_stage_i) == FirstRam + s) begin
          lower_o[l] = lower_q[ptr_q[l][s]];
          upper_o[l] = upper_q[ptr_q[l][s]];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Lazy copy: a bank written at a stage is read by no live path but its owner.
  for (genvar w = 0; w < NP; w++) begin : g_lazy
    for (genvar p = 0; p < NP; p++) begin : g_reader
      if (p != w) begin : g_other
        lazy_copy_exclusive :
        assert property (@(posedge clk) disable iff (!rst_ni)
            wr_valid_i && live_i[w] && live_i[p]
            |-> ptr_q[p][wr_stage_i-4'(FirstRam)] != 3'(w));
      end
    end
  end

  wr_stage_in_ram :
  assert property (@(posedge clk) disable iff (!rst_ni)
      wr_valid_i |-> wr_stage_i >= 4'(FirstRam) && wr_stage_i <= 4'(LastRam));

  rd_stage_in_ram :
  assert property (@(posedge clk) disable iff (!rst_ni)
      rd_valid_i |-> rd_stage_i >= 4'(FirstRam) && rd_stage_i <= 4'(LastRam));

  no_claim_during_write :
  assert property (@(posedge clk) disable iff (!rst_ni) claim_i |-> !apply_i);

  // Lineage: a live path reads the rows that its own line of paths wrote
  // last. A running write number stands for the data. Every bank row keeps
  // the number of its last write, and every path the numbers that it
  // expects, which a fork copies from the parent.
  int unsigned             stamp_q;
  int unsigned             bank_stamp_q[NP] [ 2][Depth];
  int unsigned             path_stamp_q[NP] [ 2][Depth];
  int unsigned             read_stamp_q[ 2] [NP][    2];
  logic        [AddrW-1:0] read_addr_q [ 2];
  logic        [      1:0] read_q;
  logic                    lineage_ok;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q      <= 1;
      read_q       <= '0;
      bank_stamp_q <= '{default: 0};
      path_stamp_q <= '{default: 0};
    end else begin
      read_q <= {read_q[0], rd_valid_i};
      if (rd_valid_i) begin
        for (int b = 0; b < NP; b++) begin
          for (int h = 0; h < 2; h++) begin
            read_stamp_q[0][b][h] <= bank_stamp_q[b][h][rd_addr];
          end
        end
        read_addr_q[0] <= rd_addr;
      end
      if (read_q[0]) begin
        read_stamp_q[1] <= read_stamp_q[0];
        read_addr_q[1]  <= read_addr_q[0];
      end
      if (wr_valid_i) begin
        stamp_q <= stamp_q + 1;
        for (int w = 0; w < NP; w++) begin
          if (live_i[w]) begin
            bank_stamp_q[w][wr_upper][wr_addr] <= stamp_q;
            path_stamp_q[w][wr_upper][wr_addr] <= stamp_q;
          end
        end
      end
      if (init_i) begin
        path_stamp_q <= '{default: 0};
      end else if (apply_i) begin
        for (int r = 0; r < NP; r++) begin
          path_stamp_q[r] <= path_stamp_q[parent_i[r]];
        end
      end
    end
  end

  always_comb begin
    lineage_ok = 1'b1;
    for (int l = 0; l < NP; l++) begin
      for (int h = 0; h < 2; h++) begin
        for (int s = 0; s < RamN; s++) begin
          if (live_i[l] && int'(ex_stage_i) == FirstRam + s
              && path_stamp_q[l][h][read_addr_q[1]] != 0
              && read_stamp_q[1][ptr_q[l][s]][h] != path_stamp_q[l][h][read_addr_q[1]]) begin
            lineage_ok = 1'b0;
          end
        end
      end
    end
  end

  lazy_copy_lineage :
  assert property (@(posedge clk) disable iff (!rst_ni) read_q[1] |-> lineage_ok);
`endif

endmodule
