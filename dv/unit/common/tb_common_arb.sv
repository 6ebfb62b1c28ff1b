// =============================================================================
// tb_common_arb.sv
// Priority and round-robin arbiter fairness check
// =============================================================================

// Testbench bookkeeping (counts, queues, expected values and model state) is
// updated with blocking assignments in clocked processes.
/* verilator lint_off BLKSEQ */

module tb_common_arb #(
    parameter int unsigned N      = 5,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned IdxW = $clog2(N);

  logic [   N-1:0] prio_req;
  logic [   N-1:0] prio_gnt;
  logic            prio_valid;
  logic [IdxW-1:0] prio_idx;

  logic [   N-1:0] rr_req;
  logic [   N-1:0] rr_gnt;
  logic            rr_valid;
  logic [IdxW-1:0] rr_idx;
  logic            rr_ready;

  shm_arb_prio #(
      .N(N)
  ) u_prio (
      .req_i      (prio_req),
      .gnt_o      (prio_gnt),
      .gnt_valid_o(prio_valid),
      .gnt_idx_o  (prio_idx)
  );

  shm_arb_rr #(
      .N(N)
  ) u_rr (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .req_i      (rr_req),
      .gnt_o      (rr_gnt),
      .gnt_valid_o(rr_valid),
      .gnt_idx_o  (rr_idx),
      .gnt_ready_i(rr_ready)
  );

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  int unsigned         cycle;
  int unsigned         wait_grants[N];
  int unsigned         grants     [N];
  logic        [N-1:0] hold_gnt;
  logic                hold;
  int unsigned         last_idx;
  logic        [N-1:0] accepted;
  bit                  rotating;

  initial begin
    errors_o = 0;
    done_o   = 1'b0;
    cycle    = 0;
    prio_req = '0;
    rr_req   = '0;
    rr_ready = 1'b0;
    hold     = 1'b0;
    hold_gnt = '0;
    last_idx = 0;
    accepted = '0;
    rotating = 1'b0;
    foreach (grants[i]) begin
      grants[i]      = 0;
      wait_grants[i] = 0;
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors_o++;
      if (errors_o < 10) begin
        $display("tb_common_arb cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // The second half keeps every requester busy, so the grants must rotate.
  always @(negedge clk) begin
    if (!rst_ni) begin
      rr_req   <= '0;
      rr_ready <= 1'b0;
    end else if (!done_o) begin
      logic [N-1:0] next_req;
      prio_req <= N'($urandom);
      next_req = rr_req & ~accepted;
      for (int i = 0; i < N; i++) begin
        if (cycle >= CYCLES / 2 || $urandom_range(3) == 0) begin
          next_req[i] = 1'b1;
        end
      end
      rr_req   <= next_req;
      rr_ready <= $urandom_range(2) != 0;
      cycle++;
      if (cycle >= CYCLES) begin
        for (int i = 0; i < N; i++) begin
          check(grants[i] > CYCLES / (4 * N), $sformatf(
                "requester %0d granted %0d times", i, grants[i]));
        end
        // requests stay up, a held grant must not lose its request
        rr_req   <= rr_req;
        rr_ready <= 1'b0;
        done_o   <= 1'b1;
      end
    end
  end

  // fixed priority against a reference
  always @(posedge clk) begin
    if (rst_ni && !done_o) begin
      logic [N-1:0] expect_gnt;
      expect_gnt = prio_req & (~prio_req + 1'b1);
      check(prio_gnt == expect_gnt, $sformatf("priority grant %b for %b", prio_gnt, prio_req));
      check(prio_valid == (prio_req != '0), "priority valid");
      if (prio_req != '0) begin
        check(expect_gnt[prio_idx], "priority index");
      end
    end
  end

  // round robin: held grants, no starvation, strict rotation when all request
  always @(posedge clk) begin
    if (!rst_ni) begin
      hold     <= 1'b0;
      accepted <= '0;
      foreach (wait_grants[i]) wait_grants[i] = 0;
    end else if (!done_o) begin
      check($onehot0(rr_gnt) && (rr_gnt & ~rr_req) == '0, "round-robin grant not a request");
      check(rr_valid == (rr_req != '0), "round-robin valid");
      if (hold) begin
        check(rr_gnt == hold_gnt, "grant changed before it was accepted");
      end
      hold     <= rr_valid && !rr_ready;
      hold_gnt <= rr_gnt;
      accepted <= (rr_valid && rr_ready) ? rr_gnt : '0;
      if (rr_valid && rr_ready) begin
        grants[rr_idx]++;
        // a grant held from the mixed phase may still be pending, so rotation
        // is checked from the second acceptance of the busy phase on
        if (rr_req == '1 && cycle > CYCLES / 2 + 2) begin
          if (rotating) begin
            check(int'(rr_idx) == (last_idx + 1) % N, $sformatf(
                  "rotation: %0d after %0d", rr_idx, last_idx));
          end
          rotating = 1'b1;
        end
        last_idx = 32'(rr_idx);
        for (int i = 0; i < N; i++) begin
          if (i == int'(rr_idx)) begin
            wait_grants[i] = 0;
          end else if (rr_req[i]) begin
            wait_grants[i]++;
            check(wait_grants[i] < N, $sformatf(
                  "requester %0d passed over %0d times", i, wait_grants[i]));
          end
        end
      end
    end
  end

endmodule
