// =============================================================================
// shm_cons.sv
// Code construction for the construction store and the encoder
// =============================================================================

module shm_cons
  import shm_pkg::*;
  import shm_cons_rom_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                          clk,
    input  logic                          rst_ni,
    input  logic          [SHM_RINGS-1:0] abort_i,
    output logic          [SHM_RINGS-1:0] busy_o,
    input  logic                          dec_req_valid_i,
    output logic                          dec_req_ready_o,
    input  shm_cons_req_t                 dec_req_i,
    input  logic                          enc_req_valid_i,
    output logic                          enc_req_ready_o,
    input  shm_cons_req_t                 enc_req_i,
    output logic                          wr_valid_o,
    output shm_cons_row_t                 wr_o
);

  localparam int unsigned PadBits = SHM_CONS_ILV_ROWS * SHM_ROW_LLRS;
  localparam logic [24:0] CrcPoly = 25'h1B2B117;

  // ===========================================================================
  // CRC24C constants
  // ===========================================================================

  function automatic logic [23:0] crc_times_x(input logic [23:0] value);
    return value[23] ? (value << 1) ^ CrcPoly[23:0] : value << 1;
  endfunction

  function automatic logic [23:0] crc_x_power(input int unsigned power);
    logic [23:0] value;
    value = 24'd1;
    for (int unsigned i = 0; i < power; i++) begin
      value = crc_times_x(value);
    end
    return value;
  endfunction

  // remainder of the 24 leading ones, x^24 (x^23 + ... + 1) mod g(x)
  function automatic logic [23:0] crc_leading_ones();
    logic [23:0] value;
    value = '0;
    for (int unsigned i = 24; i < 48; i++) begin
      value ^= crc_x_power(i);
    end
    return value;
  endfunction

  // column j of step s multiplies by x^(2^s): x^(j + 2^s) mod g(x)
  function automatic logic [SHM_A_W-1:0][23:0][23:0] crc_step_columns();
    logic [SHM_A_W-1:0][23:0][23:0] columns;
    for (int unsigned s = 0; s < SHM_A_W; s++) begin
      for (int unsigned j = 0; j < 24; j++) begin
        columns[s][j] = crc_x_power(j + (1 << s));
      end
    end
    return columns;
  endfunction

  localparam logic [23:0] CrcOnes = crc_leading_ones();
  localparam logic [SHM_A_W-1:0][23:0][23:0] CrcSteps = crc_step_columns();

  // ===========================================================================
  // Request arbitration
  // ===========================================================================

  typedef enum logic [1:0] {
    StIdle,
    StScan,
    StRole
  } state_e;

  state_e        state_q;
  shm_cons_req_t req_q;
  logic          enc_turn_q;
  logic          take_dec;
  logic          take_enc;
  logic          start;
  logic          scan_start;

  // An encode request waits for at most one decode construction.
  assign dec_req_ready_o = (state_q == StIdle) && !(enc_req_valid_i && enc_turn_q);
  assign enc_req_ready_o = (state_q == StIdle) && (enc_turn_q || !dec_req_valid_i);
  assign take_dec        = dec_req_valid_i && dec_req_ready_o;
  assign take_enc        = enc_req_valid_i && enc_req_ready_o;

  // The scans take the request fields from req_q, one cycle after start.
  // Interleaver rows, the CRC initial value and the parameter row belong to
  // decode constructions only.
  assign start           = take_dec;
  assign scan_start      = take_dec || take_enc;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_turn_q <= 1'b0;
    end else if (take_enc) begin
      enc_turn_q <= 1'b0;
    end else if (take_dec && enc_req_valid_i) begin
      enc_turn_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_dec) begin
      req_q <= dec_req_i;
    end else if (take_enc) begin
      req_q <= enc_req_i;
    end
  end

  // ===========================================================================
  // Rate-matching limits
  // ===========================================================================

  // Puncturing pre-freezes every index below ceil(3N/4 - E/2) when
  // E >= 3N/4, else below ceil(9N/16 - E/4). Both ceilings are taken as
  // floors of E/2 and E/4 subtracted from a whole number.
  logic [10:0] code_n;
  logic [ 9:0] punct_lim_q;
  logic [ 9:0] low_lim_q;
  logic [15:0] e_times_4;
  logic [15:0] n_times_3;

  assign code_n    = 11'd1 << req_q.n_log;
  assign e_times_4 = 16'(req_q.e) << 2;
  assign n_times_3 = 16'(code_n) + (16'(code_n) << 1);

  // The scans read the limits two cycles after the accept. Both limits are
  // below N whenever puncturing applies.
  always_ff @(posedge clk) begin
    punct_lim_q <= 10'(code_n - 11'(req_q.e[10:0]));
    if (e_times_4 >= n_times_3) begin
      low_lim_q <= 10'((code_n >> 1) + (code_n >> 2) - 11'(req_q.e >> 1));
    end else begin
      low_lim_q <= 10'((code_n >> 1) + (code_n >> 4) - 11'(req_q.e >> 2));
    end
  end

  // ===========================================================================
  // Parity-check targets
  // ===========================================================================

  // The information set holds K + n_PC positions. The n_PC - n_PC^wm least
  // reliable of them are parity checks, and with n_PC^wm = 1 one more sits at
  // the lightest row among the K most reliable.
  logic [10:0] k_all_q;
  logic [10:0] k_pc_q;
  logic [10:0] k_tilde_q;
  logic        pc_en;
  logic        weight_en;

  assign pc_en     = req_q.encode && (req_q.n_pc != '0);
  assign weight_en = pc_en && req_q.n_pc_wm;

  always_ff @(posedge clk) begin
    k_tilde_q <= req_q.k;
    k_all_q   <= req_q.k + (pc_en ? 11'(req_q.n_pc) : 11'd0);
    k_pc_q    <= req_q.k + 11'(weight_en);
  end

  // ===========================================================================
  // CRC initial value
  // ===========================================================================

  // The 24 leading ones are followed by a_pad zeros, which multiplies their
  // remainder by x^a_pad. One bit of a_pad is applied per cycle.
  logic [       23:0] crc_q;
  logic [SHM_A_W-1:0] crc_step_q;
  logic               crc_busy_q;
  logic [       23:0] crc_next;
  logic [       23:0] crc_init;

  always_comb begin
    crc_next = '0;
    for (int unsigned s = 0; s < SHM_A_W; s++) begin
      if (crc_step_q[s]) begin
        for (int unsigned j = 0; j < 24; j++) begin
          if (crc_q[j]) begin
            crc_next ^= CrcSteps[s][j];
          end
        end
      end
    end
    if (!(|(crc_step_q & req_q.a_pad))) begin
      crc_next = crc_q;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_step_q <= '0;
      crc_busy_q <= 1'b0;
    end else if (start) begin
      crc_step_q <= SHM_A_W'(1);
      crc_busy_q <= 1'b1;
    end else if (crc_busy_q) begin
      crc_step_q <= crc_step_q << 1;
      crc_busy_q <= !crc_step_q[SHM_A_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      crc_q <= CrcOnes;
    end else if (crc_busy_q) begin
      crc_q <= crc_next;
    end
  end

  // p_0 is the coefficient of x^23
  always_comb begin
    for (int r = 0; r < 24; r++) begin
      crc_init[r] = req_q.crc_dci && crc_q[23-r];
    end
  end

  // ===========================================================================
  // Scans
  // ===========================================================================

  logic                         count_done;
  logic [             9:0]      threshold;
  logic [             9:0]      pc_threshold;
  logic [             9:0]      weight_rank;
  logic                         ilv_valid;
  logic [   SHM_ROW_W-1:0]      ilv_row;
  logic [SHM_ROW_LLRS-1:0][7:0] ilv_data;
  logic [     PadBits-1:0]      pad;
  logic                         ilv_tail;
  logic                         ilv_done;
  logic                         ilv_near_q;
  logic [             3:0]      param_delay_q;
  logic                         param_emit;
  logic                         role_start;
  logic                         role_valid;
  logic [   SHM_ROW_W-1:0]      role_row;
  logic [SHM_ROW_LLRS-1:0][1:0] roles;
  logic                         role_last;


  shm_cons_count #(
      .CFG(CFG)
  ) u_count (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .start_i       (scan_start),
      .n_log_i       (req_q.n_log),
      .k_all_i       (k_all_q),
      .k_pc_i        (k_pc_q),
      .k_tilde_i     (k_tilde_q),
      .rm_mode_i     (req_q.rm_mode),
      .e_i           (req_q.e),
      .punct_lim_i   (punct_lim_q),
      .low_lim_i     (low_lim_q),
      .done_o        (count_done),
      .threshold_o   (threshold),
      .pc_threshold_o(pc_threshold),
      .weight_rank_o (weight_rank)
  );

  shm_cons_ilv #(
      .CFG(CFG)
  ) u_ilv (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .start_i    (start),
      .ilv_en_i   (req_q.ilv_en),
      .k_i        (req_q.k[SHM_DEC_K_W-1:0]),
      .a_i        (req_q.a),
      .a_pad_i    (req_q.a_pad),
      .row_valid_o(ilv_valid),
      .row_o      (ilv_row),
      .row_data_o (ilv_data),
      .pad_o      (pad),
      .tail_o     (ilv_tail),
      .done_o     (ilv_done)
  );

  shm_cons_role #(
      .CFG(CFG)
  ) u_role (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .start_i       (role_start),
      .n_log_i       (req_q.n_log),
      .rm_mode_i     (req_q.rm_mode),
      .e_i           (req_q.e),
      .punct_lim_i   (punct_lim_q),
      .low_lim_i     (low_lim_q),
      .encode_i      (req_q.encode),
      .threshold_i   (threshold),
      .pc_threshold_i(pc_threshold),
      .weight_en_i   (weight_en),
      .weight_rank_i (weight_rank),
      .pad_i         (pad),
      .row_valid_o   (role_valid),
      .row_o         (role_row),
      .roles_o       (roles),
      .last_o        (role_last)
  );

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // Interleaver rows leave during the threshold scan, then the parameter row,
  // then the role rows. The role pass starts as the last interleaver row is
  // read, because it needs the padding flags only in its fourth stage and
  // its first row leaves one cycle after that. The parameter row takes the
  // free cycle in between. An encode construction has role rows only, and
  // its role pass starts as soon as the thresholds are known, which leaves
  // the row-weight choice one cycle of margin before the pass compares
  // against it.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ilv_near_q    <= 1'b0;
      param_delay_q <= '0;
    end else begin
      param_delay_q <= {param_delay_q[2:0], role_start && !req_q.encode};
      if (start) begin
        ilv_near_q <= 1'b0;
      end else if (ilv_tail) begin
        ilv_near_q <= 1'b1;
      end
    end
  end

  assign role_start = (state_q == StScan) && count_done
                   && (req_q.encode || (ilv_near_q && !crc_busy_q));
  assign param_emit = param_delay_q[3];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (scan_start) begin
            state_q <= StScan;
          end
        end
        StScan: begin
          if (role_start) begin
            state_q <= StRole;
          end
        end
        StRole: begin
          if (role_valid && role_last) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // ===========================================================================
  // Node types
  // ===========================================================================

  // The types are formed from the role flops in the cycle that the row
  // leaves, so they add no stage.
  shm_node_e [SHM_ROW_NODES-1:0] nodes;

  shm_cons_node u_node (
      .roles_i(roles),
      .node_o (nodes)
  );

  // ===========================================================================
  // Output rows
  // ===========================================================================

  shm_cons_row_t row;
  logic         row_valid;

  always_comb begin
    row        = '0;
    row.entry  = req_q.entry;
    row.encode = req_q.encode;
    row_valid  = 1'b1;
    if (ilv_valid) begin
      row.kind = SHM_CONS_ILV;
      row.row  = ilv_row;
      row.data = ilv_data;
    end else if (param_emit) begin
      row.kind      = SHM_CONS_PARAM;
      row.data[2:0] = crc_init;
    end else if (role_valid) begin
      row.kind = SHM_CONS_ROLE;
      row.row  = role_row;
      row.last = role_last;
      for (int t = 0; t < SHM_ROW_LLRS; t++) begin
        row.data[t][1:0] = roles[t];
      end
      if (!req_q.encode) begin
        for (int j = 0; j < SHM_ROW_NODES; j++) begin
          row.data[j][4:2] = nodes[j];
        end
      end
    end else begin
      row_valid = 1'b0;
    end
  end

  logic [SHM_RING_W-1:0] wr_ring_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_o <= 1'b0;
    end else begin
      wr_valid_o <= row_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid) begin
      wr_o      <= row;
      wr_ring_q <= req_q.ring;
    end
  end

  // ===========================================================================
  // Ring activity
  // ===========================================================================

  // A construction always runs to its last row, also for an aborted ring,
  // because the store and the encoder count on whole tables, so the abort
  // only needs to be seen through busy. Decode constructions fill store
  // entries that no ring owns, so only encode constructions show busy.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SHM_RINGS-1:0] abort_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign abort_unused = abort_i;

  always_comb begin
    busy_o = '0;
    if (state_q != StIdle && req_q.encode) begin
      busy_o[req_q.ring] = 1'b1;
    end
    if (wr_valid_o && wr_o.encode) begin
      busy_o[wr_ring_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // information and known-zero roles of one construction, K in all
  logic [10:0] info_count_q;
  logic [10:0] info_row;

  always_comb begin
    info_row = '0;
    for (int t = 0; t < SHM_ROW_LLRS; t++) begin
      info_row += 11'(roles[t] != SHM_ROLE_FROZEN);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      info_count_q <= '0;
    end else if (scan_start) begin
      info_count_q <= '0;
    end else if (role_valid) begin
      info_count_q <= info_count_q + info_row;
    end
  end

  // fewer than K only when fewer positions are free, which no valid DCI geometry gives
  k_information_bits :
  assert property (@(posedge clk) disable iff (!rst_ni)
      role_valid && role_last |-> info_count_q + info_row <= k_all_q);

  one_source :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(
      {ilv_valid, param_emit, role_valid}
  ));

  encode_rows_only :
  assert property (@(posedge clk) disable iff (!rst_ni)
      req_q.encode && state_q != StIdle |-> !ilv_valid && !param_emit);

  ilv_before_roles :
  assert property (@(posedge clk) disable iff (!rst_ni) role_valid && !req_q.encode |-> ilv_done);

  encode_rows_roles_only :
  assert property (@(posedge clk) disable iff (!rst_ni)
      wr_valid_o && wr_o.encode |-> (wr_o.data & {SHM_ROW_LLRS{8'hFC}}) == '0);

  decode_rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      wr_valid_o && !wr_o.encode && wr_o.kind == SHM_CONS_ROLE
      |-> (wr_o.data & {8'hFC, {SHM_ROW_NODES{8'hE0}}}) == '0);

  // a pair is never an SPC node, so bit 4 of entries 0 to 7 stays clear
  pair_types :
  assert property (@(posedge clk) disable iff (!rst_ni)
      wr_valid_o && !wr_o.encode && wr_o.kind == SHM_CONS_ROLE
      |-> (wr_o.data[7:0] & {8{8'h10}}) == '0);

  decode_request_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      dec_req_valid_i && !dec_req_ready_o |=> dec_req_valid_i && $stable(
      dec_req_i
  ));

  encode_request_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      enc_req_valid_i && !enc_req_ready_o |=> enc_req_valid_i && $stable(
      enc_req_i
  ));

  decode_k_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      state_q == StScan && !req_q.encode |-> req_q.k <= SHM_ENC_K_W'(SHM_ILV_MAX) && req_q.k != '0);

  decode_n_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      state_q == StScan && !req_q.encode
      |-> req_q.n_log >= 4'd5 && req_q.n_log <= 4'(CFG.dec_n_log_max));

  encode_fields :
  assert property (@(posedge clk) disable iff (!rst_ni)
      state_q == StScan && req_q.encode
      |-> req_q.n_log >= 4'd5 && req_q.n_log <= 4'(CFG.enc_n_log_max) && req_q.k != '0
          && !req_q.ilv_en && !req_q.crc_dci && (req_q.n_pc == 2'd0 || req_q.n_pc == 2'd3));
`endif

endmodule
