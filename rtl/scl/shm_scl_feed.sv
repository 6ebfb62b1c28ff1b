// =============================================================================
// shm_scl_feed.sv
// Bit roles and CRC positions, one leaf pair ahead
// =============================================================================

module shm_scl_feed
  import shm_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // kept so that every engine module takes the same parameter list
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                clk,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  logic [SHM_N_LOG_W-1:0]              n_log_i,
    input  logic [    SHM_A_W-1:0]              a_i,
    input  logic [    SHM_A_W-1:0]              a_pad_i,
    output logic                                role_rd_o,
    output logic [            4:0]              role_row_o,
    input  logic [           31:0]              role_row_i,
    output logic                                ilv_rd_o,
    output logic [            3:0]              ilv_row_o,
    input  logic [           15:0][        7:0] ilv_row_i,
    output logic                                valid_o,
    input  logic                                pop_i,
    output logic [            1:0]              info_o,
    output logic [            1:0]              parity_o,
    output logic [            1:0][        4:0] parity_r_o,
    output logic [            1:0]              payload_o,
    output logic [            1:0][SHM_A_W-1:0] index_o
);

  localparam int unsigned Depth = 4;

  typedef struct packed {
    logic [1:0]              info;
    logic [1:0]              parity;
    logic [1:0][4:0]         parity_r;
    logic [1:0]              payload;
    logic [1:0][SHM_A_W-1:0] index;
  } pair_t;

  function automatic logic consumes_k(input logic [1:0] role);
    return role == SHM_ROLE_INFO || role == SHM_ROLE_KZERO;
  endfunction

  // ===========================================================================
  // Table reads
  // ===========================================================================

  logic  [            8:0]      pair_q;
  logic  [SHM_DEC_K_W-1:0]      k_q;
  logic                         running_q;
  logic                         read_q;
  logic  [            3:0]      roles_q;
  logic  [            1:0][7:0] pi_q;
  logic  [            8:0]      pairs;
  logic  [            2:0]      count;
  logic                         issue;
  logic                         push;
  logic                         push_ready;
  pair_t                        entry;

  logic                         role_valid;
  logic  [           31:0]      role_current;
  logic                         role_advance;
  logic                         ilv_valid;
  logic  [           15:0][7:0] ilv_current;
  // a pair reads only the current role row, and an interleaver value past
  // the row end only the first entry of the next one
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [           31:0]      role_next;
  logic  [           15:0][7:0] ilv_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         ilv_advance;
  logic  [            3:0]      roles;
  logic  [            1:0][7:0] ilv;
  logic  [SHM_DEC_K_W-1:0]      k_next;

  assign pairs = 9'(1 << (n_log_i - 1'b1));
  assign issue = running_q && role_valid && ilv_valid && pair_q < pairs
                 && (32'(count) + 32'(read_q) < Depth - 1);

  // roles of this pair and the interleaver values at k and k + 1
  assign roles = role_current[4*pair_q[2:0]+:4];
  assign ilv[0] = ilv_current[k_q[3:0]];
  assign ilv[1] = (k_q[3:0] == 4'hF) ? ilv_next[0] : ilv_current[k_q[3:0]+4'd1];
  assign k_next = k_q + SHM_DEC_K_W'(consumes_k(roles[1:0])) + SHM_DEC_K_W'(consumes_k(roles[3:2]));

  assign role_advance = issue && pair_q[2:0] == 3'd7;
  assign ilv_advance = issue && k_next[7:4] != k_q[7:4];

  shm_scl_window #(
      .WIDTH(32),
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
    end else if (start_i) begin
      pair_q    <= '0;
      k_q       <= '0;
      running_q <= 1'b1;
      read_q    <= 1'b0;
    end else begin
      read_q <= issue;
      if (issue) begin
        pair_q <= pair_q + 9'd1;
        k_q    <= k_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      roles_q <= roles;
      pi_q    <= ilv;
    end
  end

  // ===========================================================================
  // Classification
  // ===========================================================================

  always_comb begin
    logic [1:0][7:0] pi;
    pi[0] = pi_q[0];
    pi[1] = consumes_k(roles_q[1:0]) ? pi_q[1] : pi_q[0];
    for (int b = 0; b < 2; b++) begin
      entry.info[b]     = roles_q[2*b+:2] == SHM_ROLE_INFO;
      entry.payload[b]  = entry.info[b] && pi[b] < a_i;
      entry.parity[b]   = entry.info[b] && pi[b] >= a_pad_i;
      entry.parity_r[b] = 5'(pi[b] - a_pad_i);
      entry.index[b]    = pi[b];
    end
  end

  assign push = read_q;

  pair_t head;

  shm_fifo #(
      .T    (pair_t),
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
`endif

endmodule
