// =============================================================================
// shm_enc_ugen.sv
// Role store, u vector and lower polar stages
// =============================================================================

module shm_enc_ugen
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    input  logic                              row_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shm_cons_row_t                     row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              row_last_o,
    input  logic                              start_i,
    input  logic                              bank_i,
    input  logic         [               5:0] words_i,
    input  logic         [   SHM_UCI_A_W-1:0] base_i,
    input  logic         [   SHM_ENC_K_W-1:0] block_bits_i,
    input  logic         [   SHM_ENC_K_W-1:0] k_i,
    input  logic         [              10:0] crc_i,
    output logic         [   SHM_UCI_A_W-1:0] window_pos_o,
    input  logic         [SHM_ENC_WORD_W-1:0] window_i,
    output logic                              reads_done_o,
    output logic                              wr_valid_o,
    output logic                              wr_bank_o,
    output logic         [               4:0] wr_addr_o,
    output logic         [SHM_ENC_WORD_W-1:0] wr_data_o,
    output logic                              done_o,
    output logic                              busy_o
);

  localparam int unsigned WordW = SHM_ENC_WORD_W;
  localparam int unsigned RoleWords = SHM_ENC_N_MAX / WordW;
  localparam int unsigned RowLanes = SHM_ROW_LLRS;
  localparam int unsigned CountW = $clog2(WordW + 1);
  localparam int unsigned DistW = SHM_ENC_K_W + 1;
  localparam logic signed [DistW-1:0] CrcReach = -11;
  localparam logic signed [DistW-1:0] WordReach = DistW'(WordW);

  // ===========================================================================
  // Role store
  // ===========================================================================

  // Two role rows per word. Rows of the next block may be written while this
  // block reads, because reads start first and run two rows a cycle.
  logic               row_take;
  logic [2*WordW-1:0] row_bits;
  logic [        1:0] row_mask;
  logic               role_rd_en;
  logic [        4:0] role_rd_addr;
  logic [2*WordW-1:0] role_word;

  assign row_take   = row_valid_i && row_i.encode && row_i.kind == SHM_CONS_ROLE;
  assign row_last_o = row_take && row_i.last;
  assign row_mask   = row_i.row[0] ? 2'b10 : 2'b01;

  always_comb begin
    for (int unsigned t = 0; t < RowLanes; t++) begin
      row_bits[2*t+:2]       = row_i.data[t][1:0];
      row_bits[WordW+2*t+:2] = row_i.data[t][1:0];
    end
  end

  shm_ram_1r1w #(
      .DEPTH (RoleWords),
      .WIDTH (2 * WordW),
      .MASK_W(2)
  ) u_roles (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .wr_en_i  (row_take),
      .wr_addr_i(row_i.row[5:1]),
      .wr_mask_i(row_mask),
      .wr_data_i(row_bits),
      .rd_en_i  (role_rd_en),
      .rd_addr_i(role_rd_addr),
      .rd_data_o(role_word)
  );

  // ===========================================================================
  // Word sequence
  // ===========================================================================

  logic                          active_q;
  logic        [            5:0] issue_q;
  logic        [            5:0] words_q;
  logic                          bank_q;
  logic        [SHM_UCI_A_W-1:0] pos_q;
  logic signed [      DistW-1:0] dist_q;
  logic        [           10:0] crc_q;

  assign role_rd_en   = active_q;
  assign role_rd_addr = issue_q[4:0];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      issue_q  <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      issue_q  <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      issue_q  <= '0;
    end else if (active_q) begin
      issue_q  <= issue_q + 1'b1;
      active_q <= issue_q + 1'b1 != words_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start_i) begin
      words_q <= words_i;
      bank_q  <= bank_i;
      crc_q   <= crc_i;
    end
  end

  // ===========================================================================
  // Stage 1: roles and c window
  // ===========================================================================

  logic              s1_valid_q;
  logic              s1_last_q;
  logic [       4:0] s1_addr_q;
  logic [ WordW-1:0] info;
  logic [ WordW-1:0] check;
  logic [CountW-1:0] info_count;
  logic [ WordW-1:0] window;
  logic [ WordW-1:0] payload_keep;
  logic [ WordW-1:0] crc_part;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= active_q;
      s1_last_q  <= active_q && issue_q + 1'b1 == words_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_addr_q <= issue_q[4:0];
  end

  always_comb begin
    info_count = '0;
    for (int unsigned j = 0; j < WordW; j++) begin
      info[j]  = role_word[2*j+:2] == SHM_ROLE_INFO;
      check[j] = role_word[2*j+:2] == SHM_ROLE_PC;
      info_count += CountW'(info[j]);
    end
  end

  // The window holds c_k to c_(k+31). Bits at and past the block end come
  // from the CRC, dist_q places its first bit.
  always_comb begin
    payload_keep = '1;
    crc_part     = '0;
    if (dist_q <= 0) begin
      payload_keep = '0;
      if (dist_q > CrcReach) begin
        crc_part = WordW'(crc_q >> (-dist_q));
      end
    end else if (dist_q < WordReach) begin
      payload_keep = (WordW'(1) << dist_q) - 1'b1;
      crc_part     = WordW'({21'd0, crc_q} << dist_q);
    end
    window = (window_i & payload_keep) | crc_part;
  end

  always_ff @(posedge clk) begin
    if (start_i) begin
      pos_q  <= base_i;
      dist_q <= DistW'(block_bits_i);
    end else if (s1_valid_q) begin
      pos_q  <= pos_q + SHM_UCI_A_W'(info_count);
      dist_q <= dist_q - DistW'(info_count);
    end
  end

  assign window_pos_o = pos_q;
  assign reads_done_o = s1_valid_q && s1_last_q;

  // ===========================================================================
  // Stage 2: information and parity-check bits
  // ===========================================================================

  logic             s2_valid_q;
  logic             s2_last_q;
  logic [      4:0] s2_addr_q;
  logic [WordW-1:0] s2_info_q;
  logic [WordW-1:0] s2_check_q;
  logic [WordW-1:0] s2_window_q;
  logic [WordW-1:0] placed;
  logic [WordW-1:0] u_word;
  logic [      4:0] residue_q;
  logic [      4:0] residue_next;
  logic [      4:0] class_sum;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else if (flush_i) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_last_q  <= s1_valid_q && s1_last_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_addr_q   <= s1_addr_q;
    s2_info_q   <= info;
    s2_check_q  <= check;
    s2_window_q <= window;
  end

  // information position j takes window bit (information positions below j)
  always_comb begin
    logic [CountW-1:0] preceding;
    preceding = '0;
    for (int unsigned j = 0; j < WordW; j++) begin
      placed[j] = s2_info_q[j] && s2_window_q[preceding[4:0]];
      preceding += CountW'(s2_info_q[j]);
    end
  end

  // The cyclic register at index n is the parity of the information bits
  // below n with the same index mod 5. residue_q[r] holds that parity for
  // the positions of this word with j mod 5 = r, and 32 mod 5 = 2 turns it
  // by two classes per word.
  always_comb begin
    logic [4:0] running;
    running   = residue_q;
    class_sum = '0;
    for (int unsigned j = 0; j < WordW; j++) begin
      u_word[j] = s2_check_q[j] ? running[j%5] : placed[j];
      running[j%5] ^= placed[j];
      class_sum[j%5] ^= placed[j];
    end
    for (int unsigned r = 0; r < 5; r++) begin
      residue_next[r] = residue_q[(r+2)%5] ^ class_sum[(r+2)%5];
    end
  end

  always_ff @(posedge clk) begin
    if (start_i) begin
      residue_q <= '0;
    end else if (s2_valid_q) begin
      residue_q <= residue_next;
    end
  end

  // ===========================================================================
  // Stage 3: lower stages of the transform
  // ===========================================================================

  logic             s3_valid_q;
  logic             s3_last_q;
  logic [      4:0] s3_addr_q;
  logic [WordW-1:0] s3_u_q;
  logic [WordW-1:0] d_word;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_last_q  <= 1'b0;
    end else if (flush_i) begin
      s3_valid_q <= 1'b0;
      s3_last_q  <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_last_q  <= s2_valid_q && s2_last_q;
    end
  end

  always_ff @(posedge clk) begin
    s3_addr_q <= s2_addr_q;
    s3_u_q    <= u_word;
  end

  // x_i ^= x_(i + 2^s) for every i with bit s clear
  always_comb begin
    d_word = s3_u_q;
    for (int unsigned s = 0; s < 5; s++) begin
      for (int unsigned j = 0; j < WordW; j++) begin
        if (((j >> s) & 1) == 0) begin
          d_word[j] ^= d_word[j+(1<<s)];
        end
      end
    end
  end

  assign wr_valid_o = s3_valid_q;
  assign wr_bank_o  = bank_q;
  assign wr_addr_o  = s3_addr_q;
  assign wr_data_o  = d_word;
  assign done_o     = s3_valid_q && s3_last_q;
  assign busy_o     = active_q || s1_valid_q || s2_valid_q || s3_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> !busy_o);

  word_count_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      start_i |-> words_i != '0 && words_i <= 6'(1 << (CFG.enc_n_log_max - 5)));

  // every c bit is placed exactly once
  logic [SHM_ENC_K_W-1:0] k_q;
  logic [SHM_ENC_K_W-1:0] taken_q;

  always_ff @(posedge clk) begin
    if (start_i) begin
      k_q     <= k_i;
      taken_q <= '0;
    end else if (s1_valid_q) begin
      taken_q <= taken_q + SHM_ENC_K_W'(info_count);
    end
  end

  all_bits_taken :
  assert property (@(posedge clk) disable iff (!rst_ni || flush_i) reads_done_o |=> taken_q == k_q);
`endif

endmodule
