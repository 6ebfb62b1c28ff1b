// =============================================================================
// shm_cons_count.sv
// Rank threshold scan of the reliability sequence
// =============================================================================

module shm_cons_count
  import shm_pkg::*;
  import shm_cons_rom_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic         [SHM_N_LOG_W-1:0] n_log_i,
    input  logic         [SHM_DEC_K_W-1:0] k_i,
    input  shm_rm_mode_e                   rm_mode_i,
    input  logic         [    SHM_E_W-1:0] e_i,
    input  logic         [            9:0] punct_lim_i,
    input  logic         [            9:0] low_lim_i,
    output logic                           done_o,
    output logic         [            9:0] threshold_o
);

  localparam int unsigned LaneW = $clog2(SHM_ROW_LLRS);

  // ===========================================================================
  // Row issue
  // ===========================================================================

  // Rows are read from the most reliable down. Issue stops once the
  // threshold is found, and the rows still in the pipeline are dropped.
  logic       issue_q;
  logic [4:0] issue_row_q;
  logic [4:0] last_row;
  logic       found_q;

  assign last_row = 5'((10'd1 << n_log_i) >> 4) - 5'd1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q     <= 1'b0;
      issue_row_q <= '0;
    end else if (start_i) begin
      issue_q     <= 1'b1;
      issue_row_q <= '0;
    end else if (issue_q) begin
      issue_row_q <= issue_row_q + 5'd1;
      if (issue_row_q == last_row || found_q) begin
        issue_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Stage 1, table read
  // ===========================================================================

  logic                         s1_valid_q;
  logic [             4:0]      s1_row_q;
  logic [             8:0]      s1_index_q [SHM_ROW_LLRS];
  logic [             5:0]      table_row;
  logic [SHM_ROW_LLRS-1:0][8:0] rel_row;

  assign table_row = 6'((10'd1 << n_log_i) >> 4) - 6'd2 + 6'(issue_row_q);
  assign rel_row   = shm_cons_rel(table_row);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_q && !start_i;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      s1_row_q <= issue_row_q;
      for (int t = 0; t < SHM_ROW_LLRS; t++) begin
        s1_index_q[t] <= rel_row[t];
      end
    end
  end

  // ===========================================================================
  // Stage 2, pre-frozen test
  // ===========================================================================

  logic [             9:0] s1_index_wide[SHM_ROW_LLRS];
  logic [SHM_ROW_LLRS-1:0] s1_frozen;
  logic                    s2_valid_q;
  logic [             4:0] s2_row_q;
  logic [SHM_ROW_LLRS-1:0] s2_free_q;

  always_comb begin
    for (int t = 0; t < SHM_ROW_LLRS; t++) begin
      s1_index_wide[t] = 10'(s1_index_q[t]);
    end
  end

  shm_cons_frozen #(
      .CFG(CFG)
  ) u_frozen (
      .n_log_i    (n_log_i),
      .rm_mode_i  (rm_mode_i),
      .e_i        (e_i),
      .punct_lim_i(punct_lim_i),
      .low_lim_i  (low_lim_i),
      .index_i    (s1_index_wide),
      .frozen_o   (s1_frozen)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !start_i;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_row_q  <= s1_row_q;
      s2_free_q <= ~s1_frozen;
    end
  end

  // ===========================================================================
  // Stage 3, running count within the row
  // ===========================================================================

  logic                    s3_valid_q;
  logic [             4:0] s3_row_q;
  logic [SHM_ROW_LLRS-1:0] s3_free_q;
  logic [         LaneW:0] s3_prefix_q[SHM_ROW_LLRS];
  logic [         LaneW:0] prefix     [SHM_ROW_LLRS];

  always_comb begin
    logic [LaneW:0] sum;
    sum = '0;
    for (int t = 0; t < SHM_ROW_LLRS; t++) begin
      sum       = sum + (LaneW + 1)'(s2_free_q[t]);
      prefix[t] = sum;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && !start_i;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_row_q    <= s2_row_q;
      s3_free_q   <= s2_free_q;
      s3_prefix_q <= prefix;
    end
  end

  // ===========================================================================
  // Stage 4, threshold
  // ===========================================================================

  // The lane where the count of free positions reaches K holds the K-th
  // most reliable free index, and its rank is the threshold. N - 1 - x is
  // taken as a mask of x because N is a power of two.
  logic [             9:0] count_q;
  logic [SHM_ROW_LLRS-1:0] hit;
  logic [             9:0] hit_rank;
  logic                    hit_any;

  always_comb begin
    hit_any  = 1'b0;
    hit_rank = '0;
    for (int t = 0; t < SHM_ROW_LLRS; t++) begin
      hit[t] = s3_free_q[t] && (count_q + 10'(s3_prefix_q[t]) == 10'(k_i));
    end
    for (int t = SHM_ROW_LLRS - 1; t >= 0; t--) begin
      if (hit[t]) begin
        hit_any  = 1'b1;
        hit_rank = ((10'd1 << n_log_i) - 10'd1) & ~{1'b0, s3_row_q, 4'(t)};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      found_q     <= 1'b0;
      done_o      <= 1'b0;
      threshold_o <= '0;
    end else if (start_i) begin
      count_q     <= '0;
      found_q     <= 1'b0;
      done_o      <= 1'b0;
      threshold_o <= '0;
    end else if (s3_valid_q && !found_q) begin
      count_q <= count_q + 10'(s3_prefix_q[SHM_ROW_LLRS-1]);
      if (hit_any) begin
        found_q     <= 1'b1;
        done_o      <= 1'b1;
        threshold_o <= hit_rank;
      end else if (s3_row_q == last_row) begin
        // fewer free positions than K, every free position carries information
        done_o <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  one_hit :
  assert property (@(posedge clk) disable iff (!rst_ni) s3_valid_q |-> $onehot0(hit));

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> !issue_q);
`endif

endmodule
