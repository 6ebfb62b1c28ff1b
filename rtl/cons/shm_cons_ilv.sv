// =============================================================================
// shm_cons_ilv.sv
// Input-bit interleaver rows and padding flags
// =============================================================================

module shm_cons_ilv
  import shm_pkg::*;
  import shm_cons_rom_pkg::*;
#(
    // same parameter list as every unit module, no build option applies here
    /* verilator lint_off UNUSEDPARAM */
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                           clk,
    input  logic                                           rst_ni,
    input  logic                                           start_i,
    input  logic                                           ilv_en_i,
    input  logic [                   SHM_DEC_K_W-1:0]      k_i,
    input  logic [                       SHM_A_W-1:0]      a_i,
    input  logic [                       SHM_A_W-1:0]      a_pad_i,
    output logic                                           row_valid_o,
    output logic [                     SHM_ROW_W-1:0]      row_o,
    output logic [                  SHM_ROW_LLRS-1:0][7:0] row_data_o,
    output logic [SHM_CONS_ILV_ROWS*SHM_ROW_LLRS-1:0]      pad_o,
    output logic                                           tail_o,
    output logic                                           done_o
);

  localparam int unsigned LaneW = $clog2(SHM_ROW_LLRS);
  localparam int unsigned Buffer = 2 * SHM_ROW_LLRS;

  // ===========================================================================
  // Row issue
  // ===========================================================================

  logic       issue_q;
  logic [3:0] issue_row_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q     <= 1'b0;
      issue_row_q <= '0;
    end else if (start_i) begin
      issue_q     <= 1'b1;
      issue_row_q <= '0;
    end else if (issue_q) begin
      issue_row_q <= issue_row_q + 4'd1;
      if (32'(issue_row_q) == SHM_CONS_ILV_ROWS - 1) begin
        issue_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Stage 1, table read
  // ===========================================================================

  // With the interleaver off the table is replaced by the identity.
  logic                         s1_valid_q;
  logic                         s1_final_q;
  logic [             7:0]      s1_value_q  [SHM_ROW_LLRS];
  logic [SHM_ROW_LLRS-1:0]      s1_inside_q;
  logic [SHM_ROW_LLRS-1:0][7:0] ilv_row;

  assign ilv_row = shm_cons_ilv(issue_row_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_q && !start_i;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      s1_final_q <= 32'(issue_row_q) == SHM_CONS_ILV_ROWS - 1;
      for (int t = 0; t < SHM_ROW_LLRS; t++) begin
        s1_value_q[t]  <= ilv_en_i ? ilv_row[t] : {issue_row_q, 4'(t)};
        s1_inside_q[t] <= 32'({issue_row_q, 4'(t)}) < SHM_ILV_MAX;
      end
    end
  end

  // the last rows leave and the flags are complete within three cycles
  assign tail_o = s1_valid_q && s1_final_q;

  // ===========================================================================
  // Stage 2, selection
  // ===========================================================================

  // Entries of the 164-entry table at or above 164 - K, less 164 - K, form
  // the pattern for K.
  logic [             7:0] offset;
  logic                    s2_valid_q;
  logic                    s2_final_q;
  logic [             7:0] s2_value_q  [SHM_ROW_LLRS];
  logic [SHM_ROW_LLRS-1:0] s2_select_q;
  logic [SHM_ROW_LLRS-1:0] s2_pad_q;

  assign offset = ilv_en_i ? 8'(SHM_ILV_MAX) - k_i : 8'd0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !start_i;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_final_q <= s1_final_q;
      for (int t = 0; t < SHM_ROW_LLRS; t++) begin
        logic [7:0] value;
        value = s1_value_q[t] - offset;
        s2_value_q[t]  <= value;
        s2_select_q[t] <= s1_inside_q[t] && (s1_value_q[t] >= offset) && (value < k_i);
        s2_pad_q[t]    <= (value >= a_i) && (value < a_pad_i);
      end
    end
  end

  // ===========================================================================
  // Stage 3, output positions
  // ===========================================================================

  logic                    s3_valid_q;
  logic                    s3_final_q;
  logic [             7:0] s3_value_q  [SHM_ROW_LLRS];
  logic [SHM_ROW_LLRS-1:0] s3_select_q;
  logic [SHM_ROW_LLRS-1:0] s3_pad_q;
  logic [       LaneW-1:0] s3_place_q  [SHM_ROW_LLRS];
  logic [         LaneW:0] s3_total_q;
  logic [       LaneW-1:0] place       [SHM_ROW_LLRS];
  logic [         LaneW:0] total;

  always_comb begin
    total = '0;
    for (int t = 0; t < SHM_ROW_LLRS; t++) begin
      place[t] = total[LaneW-1:0];
      total    = total + (LaneW + 1)'(s2_select_q[t]);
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
      s3_final_q  <= s2_final_q;
      s3_value_q  <= s2_value_q;
      s3_select_q <= s2_select_q;
      s3_pad_q    <= s2_pad_q;
      s3_place_q  <= place;
      s3_total_q  <= total;
    end
  end

  // ===========================================================================
  // Stage 4, compaction
  // ===========================================================================

  // Selected entries are packed behind the fill level of a two-row buffer.
  // A full row leaves at once, the remainder moves down.
  logic [          7:0] buffer_q     [Buffer];
  logic [   Buffer-1:0] buffer_pad_q;
  logic [      LaneW:0] fill_q;
  logic                 flush_q;
  logic [          7:0] merged       [Buffer];
  logic [   Buffer-1:0] merged_pad;
  logic [    LaneW+1:0] level;
  logic [SHM_ROW_W-1:0] out_row_q;
  logic                 emit;

  always_comb begin
    level = (LaneW + 2)'(fill_q) + (LaneW + 2)'(s3_total_q);
    for (int s = 0; s < Buffer; s++) begin
      logic [LaneW+1:0] slot;
      slot          = (LaneW + 2)'(s) - (LaneW + 2)'(fill_q);
      merged[s]     = '0;
      merged_pad[s] = 1'b0;
      if (s < 32'(fill_q)) begin
        merged[s]     = buffer_q[s];
        merged_pad[s] = buffer_pad_q[s];
      end else if (s3_valid_q) begin
        for (int t = 0; t < SHM_ROW_LLRS; t++) begin
          if (s3_select_q[t] && slot == (LaneW + 2)'(s3_place_q[t])) begin
            merged[s]     = s3_value_q[t];
            merged_pad[s] = s3_pad_q[t];
          end
        end
      end
    end
    emit = (s3_valid_q && (level >= (LaneW + 2)'(SHM_ROW_LLRS) || (s3_final_q && level != '0)))
        || flush_q;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q      <= '0;
      flush_q     <= 1'b0;
      done_o      <= 1'b0;
      out_row_q   <= '0;
      row_o       <= '0;
      row_valid_o <= 1'b0;
    end else if (start_i) begin
      fill_q      <= '0;
      flush_q     <= 1'b0;
      done_o      <= 1'b0;
      out_row_q   <= '0;
      row_valid_o <= 1'b0;
    end else begin
      row_valid_o <= emit;
      if (emit) begin
        out_row_q <= out_row_q + 1'b1;
        row_o     <= out_row_q;
      end
      if (s3_valid_q && s3_final_q && level <= (LaneW + 2)'(SHM_ROW_LLRS)) begin
        fill_q <= '0;
        done_o <= 1'b1;
      end else if (s3_valid_q) begin
        fill_q  <= emit ? (LaneW + 1)'(level - (LaneW + 2)'(SHM_ROW_LLRS)) : (LaneW + 1)'(level);
        flush_q <= s3_final_q;
      end else if (flush_q) begin
        fill_q  <= '0;
        flush_q <= 1'b0;
        done_o  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      for (int t = 0; t < SHM_ROW_LLRS; t++) begin
        row_data_o[t] <= merged[t];
        buffer_q[t]   <= merged[t+SHM_ROW_LLRS];
      end
      buffer_pad_q[SHM_ROW_LLRS-1:0] <= merged_pad[Buffer-1:SHM_ROW_LLRS];
    end else begin
      buffer_q     <= merged;
      buffer_pad_q <= merged_pad;
    end
  end

  // ===========================================================================
  // Padding flags
  // ===========================================================================

  // Bit k is set when c'_k is a padding bit of a DCI shorter than 12 bits.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_o <= '0;
    end else if (start_i) begin
      pad_o <= '0;
    end else if (emit) begin
      for (int r = 0; r < SHM_CONS_ILV_ROWS; r++) begin
        if (out_row_q == SHM_ROW_W'(r)) begin
          pad_o[r*SHM_ROW_LLRS+:SHM_ROW_LLRS] <= merged_pad[SHM_ROW_LLRS-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  fill_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni) fill_q < (LaneW + 1)'(SHM_ROW_LLRS));

  rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      row_valid_o |-> 32'(row_o) < SHM_CONS_ILV_ROWS);
`endif

endmodule
