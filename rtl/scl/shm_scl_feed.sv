// =============================================================================
// shm_scl_feed.sv
// Decoding units with their roles and CRC positions
// =============================================================================

module shm_scl_feed
  import shm_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // kept so that every engine module takes the same parameter list
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                          clk,
    input  logic                                          rst_ni,
    input  logic                                          start_i,
    input  logic          [ SHM_N_LOG_W-1:0]              n_log_i,
    input  logic          [     SHM_A_W-1:0]              a_i,
    input  logic          [     SHM_A_W-1:0]              a_pad_i,
    input  logic          [             1:0]              list_log_i,
    input  logic                                          fast_dis_i,
    output logic                                          role_rd_o,
    output logic          [             4:0]              role_row_o,
    input  shm_role_row_t                                 role_row_i,
    output logic                                          ilv_rd_o,
    output logic          [             3:0]              ilv_row_o,
    input  logic          [            15:0][        7:0] ilv_row_i,
    output logic                                          valid_o,
    input  logic                                          pop_i,
    output logic                                          node_o,
    output logic          [ SHM_N_LOG_W-1:0]              stage_o,
    output shm_node_e                                     type_o,
    output logic          [             1:0]              info_o,
    output logic          [SHM_ROW_LLRS-1:0]              parity_o,
    output logic          [SHM_ROW_LLRS-1:0][        4:0] parity_r_o,
    output logic          [SHM_ROW_LLRS-1:0]              payload_o,
    output logic          [SHM_ROW_LLRS-1:0][SHM_A_W-1:0] index_o
);

  localparam int unsigned Depth = 4;
  localparam int unsigned M = SHM_ROW_LLRS;
  localparam int unsigned RowPairs = M / 2;
  localparam int unsigned PairW = $clog2(RowPairs);
  localparam int unsigned RoleW = $bits(shm_role_row_t);

  // one leaf pair or one node decoded whole
  typedef struct packed {
    logic                      node;
    logic [SHM_N_LOG_W-1:0]    stage;
    shm_node_e                 kind;
    logic [1:0]                info;
    logic [M-1:0]              parity;
    logic [M-1:0][4:0]         parity_r;
    logic [M-1:0]              payload;
    logic [M-1:0][SHM_A_W-1:0] index;
  } unit_t;

  function automatic logic consumes_k(input logic [1:0] role);
    return role == SHM_ROLE_INFO || role == SHM_ROLE_KZERO;
  endfunction

  // ===========================================================================
  // Table reads
  // ===========================================================================

  logic          [            8:0]      pair_q;
  logic          [SHM_DEC_K_W-1:0]      k_q;
  logic                                 running_q;
  logic                                 read_q;
  logic                                 fast_q;
  logic          [            8:0]      pairs;
  logic          [            2:0]      count;
  logic                                 issue;
  logic                                 push;
  logic                                 push_ready;
  unit_t                                entry;

  logic                                 role_valid;
  shm_role_row_t                        role_current;
  logic                                 role_advance;
  logic                                 ilv_valid;
  logic          [           15:0][7:0] ilv_current;
  logic          [           15:0][7:0] ilv_next;
  // a unit reads only the current role row
  /* verilator lint_off UNUSEDSIGNAL */
  shm_role_row_t                        role_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 ilv_advance;
  logic          [SHM_DEC_K_W-1:0]      k_next;

  assign pairs = 9'(1 << (n_log_i - 1'b1));
  assign issue = running_q && role_valid && ilv_valid && pair_q < pairs
                 && (32'(count) + 32'(read_q) < Depth - 1);

  // ===========================================================================
  // Unit choice
  // ===========================================================================

  // The unit at a pair is the largest node starting there that is decoded
  // whole, else the leaf pair. Nodes above 16 leaves are never decoded whole.
  function automatic logic whole(input shm_node_e kind, input logic fast,
                                 input logic [1:0] list_log);
    if (!fast) begin
      return 1'b0;
    end
    if (kind == SHM_NODE_R0) begin
      return 1'b1;
    end
    return list_log != '0 && (kind == SHM_NODE_REP || kind == SHM_NODE_R1 || kind == SHM_NODE_SPC);
  endfunction

  logic      [      PairW-1:0]      row_pair;
  logic                             unit_node;
  logic      [SHM_N_LOG_W-1:0]      unit_stage;
  shm_node_e                        unit_type;
  logic      [          M-1:0][1:0] unit_roles;
  logic      [            M:0][4:0] prefix;
  logic      [          M-1:0][7:0] unit_pi;
  logic      [            4:0]      unit_k;

  assign row_pair = pair_q[PairW-1:0];

  always_comb begin
    shm_node_e kind4;
    shm_node_e kind3;
    shm_node_e kind2;
    shm_node_e kind1;
    kind4      = role_current.node[14];
    kind3      = role_current.node[12+int'(row_pair[2])];
    kind2      = role_current.node[8+int'(row_pair[2:1])];
    kind1      = role_current.node[row_pair];
    unit_node  = 1'b1;
    unit_stage = SHM_N_LOG_W'(1);
    unit_type  = kind1;
    if (row_pair == '0 && whole(kind4, fast_q, list_log_i)) begin
      unit_stage = SHM_N_LOG_W'(4);
      unit_type  = kind4;
    end else if (row_pair[1:0] == '0 && whole(kind3, fast_q, list_log_i)) begin
      unit_stage = SHM_N_LOG_W'(3);
      unit_type  = kind3;
    end else if (row_pair[0] == 1'b0 && whole(kind2, fast_q, list_log_i)) begin
      unit_stage = SHM_N_LOG_W'(2);
      unit_type  = kind2;
    end else if (!whole(kind1, fast_q, list_log_i)) begin
      unit_node = 1'b0;
      unit_type = SHM_NODE_NONE;
    end
  end

  // k of every leaf from the unit start, whatever the unit's size
  always_comb begin
    logic [4:0] running;
    running = '0;
    for (int j = 0; j < M; j++) begin
      logic [1:0] role;
      role = (2 * int'(row_pair) + j < M) ? role_current.role[2*int'(row_pair)+j] : SHM_ROLE_FROZEN;
      unit_roles[j] = (j < (1 << unit_stage)) ? role : SHM_ROLE_FROZEN;
      prefix[j] = running;
      running = running + 5'(consumes_k(role));
    end
    prefix[M] = running;
    for (int j = 0; j < M; j++) begin
      logic [4:0] at;
      at         = 5'(k_q[3:0]) + prefix[j];
      unit_pi[j] = at[4] ? ilv_next[at[3:0]] : ilv_current[at[3:0]];
    end
    unique case (unit_stage)
      SHM_N_LOG_W'(1): unit_k = prefix[2];
      SHM_N_LOG_W'(2): unit_k = prefix[4];
      SHM_N_LOG_W'(3): unit_k = prefix[8];
      default:         unit_k = prefix[M];
    endcase
  end

  assign k_next       = k_q + SHM_DEC_K_W'(unit_k);
  assign role_advance = issue && (4'(row_pair) + 4'(1 << (unit_stage - 1'b1))) == 4'(RowPairs);
  assign ilv_advance  = issue && k_next[7:4] != k_q[7:4];

  shm_scl_window #(
      .WIDTH(RoleW),
      .ROW_W(5)
  ) u_role_window (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .advance_i(role_advance),
      .rd_o     (role_rd_o),
      .rd_row_o (role_row_o),
      .rd_data_i(role_row_i),
      .valid_o  (role_valid),
      .current_o(role_current),
      .next_o   (role_next)
  );

  shm_scl_window #(
      .WIDTH(128),
      .ROW_W(4)
  ) u_ilv_window (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .advance_i(ilv_advance),
      .rd_o     (ilv_rd_o),
      .rd_row_o (ilv_row_o),
      .rd_data_i(ilv_row_i),
      .valid_o  (ilv_valid),
      .current_o(ilv_current),
      .next_o   (ilv_next)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q    <= '0;
      k_q       <= '0;
      running_q <= 1'b0;
      read_q    <= 1'b0;
      fast_q    <= 1'b0;
    end else if (start_i) begin
      pair_q    <= '0;
      k_q       <= '0;
      running_q <= 1'b1;
      read_q    <= 1'b0;
      fast_q    <= !fast_dis_i;
    end else begin
      read_q <= issue;
      if (issue) begin
        pair_q <= pair_q + 9'(1 << (unit_stage - 1'b1));
        k_q    <= k_next;
      end
    end
  end

  // ===========================================================================
  // Classification
  // ===========================================================================

  logic                             node_q;
  logic      [SHM_N_LOG_W-1:0]      stage_q;
  shm_node_e                        type_q;
  logic      [          M-1:0][1:0] roles_q;
  logic      [          M-1:0][7:0] pi_q;

  always_ff @(posedge clk) begin
    if (issue) begin
      node_q  <= unit_node;
      stage_q <= unit_stage;
      type_q  <= unit_type;
      roles_q <= unit_roles;
      pi_q    <= unit_pi;
    end
  end

  always_comb begin
    entry.node  = node_q;
    entry.stage = stage_q;
    entry.kind  = type_q;
    entry.info  = {roles_q[1] == SHM_ROLE_INFO, roles_q[0] == SHM_ROLE_INFO};
    for (int j = 0; j < M; j++) begin
      logic info;
      info              = roles_q[j] == SHM_ROLE_INFO;
      entry.payload[j]  = info && pi_q[j] < a_i;
      entry.parity[j]   = info && pi_q[j] >= a_pad_i;
      entry.parity_r[j] = 5'(pi_q[j] - a_pad_i);
      entry.index[j]    = pi_q[j];
    end
  end

  assign push = read_q;

  unit_t head;

  shm_fifo #(
      .T    (unit_t),
      .DEPTH(Depth)
  ) u_queue (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (start_i),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (entry),
      .out_valid_o(valid_o),
      .out_ready_i(pop_i),
      .out_data_o (head),
      .count_o    (count),
      .full_o     (),
      .empty_o    ()
  );

  assign node_o     = head.node;
  assign stage_o    = head.stage;
  assign type_o     = head.kind;
  assign info_o     = head.info;
  assign parity_o   = head.parity;
  assign parity_r_o = head.parity_r;
  assign payload_o  = head.payload;
  assign index_o    = head.index;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  no_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_ni) push |-> push_ready);

  no_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_ni) pop_i |-> valid_o);

  // The feed goes on issuing after the last unit of its job while the active
  // slot holds a job of larger N that has not started. Such units read role
  // rows that may not have been written since reset, and the start flushes
  // them, so the unit checks take only the units of the started job.
  logic [8:0] job_pairs_q;
  logic       job_unit;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      job_pairs_q <= '0;
    end else if (start_i) begin
      job_pairs_q <= pairs;
    end
  end

  assign job_unit = issue && !start_i && pair_q < job_pairs_q;

  // a unit stays inside its role row and inside the code
  unit_inside_row :
  assert property (@(posedge clk) disable iff (!rst_ni)
      job_unit |-> 32'(row_pair) + (1 << (unit_stage - 1'b1)) <= RowPairs
                   && 32'(pair_q) + (1 << (unit_stage - 1'b1)) <= 32'(pairs));

  unit_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni)
      job_unit |-> (32'(row_pair) & ((1 << (unit_stage - 1'b1)) - 1)) == 0);

  pair_units_bitwise :
  assert property (@(posedge clk) disable iff (!rst_ni) job_unit && !fast_q |-> !unit_node);

  list1_rate0_only :
  assert property (@(posedge clk) disable iff (!rst_ni)
      job_unit && list_log_i == '0 && unit_node |-> unit_type == SHM_NODE_R0);

  // the leaves of a node reach at most one interleaver row ahead
  unit_ilv_window :
  assert property (@(posedge clk) disable iff (!rst_ni)
      job_unit |-> 6'(k_q[3:0]) + 6'(unit_k) <= 6'd32);
`endif

endmodule
