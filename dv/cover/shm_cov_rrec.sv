// =============================================================================
// shm_cov_rrec.sv
// Cover points of repetition combining
// =============================================================================

module shm_cov_rrec
  import shm_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_ni,
    input logic                                      s1_valid,
    input logic                                      s1_accumulate,
    input logic [SHM_ROW_LLRS-1:0]                   s1_live,
    input logic [SHM_ROW_LLRS-1:0][SHM_LLR_W-1:0]    old_llr,
    input logic [SHM_ROW_LLRS-1:0][SHM_LLR_W-1:0]    new_llr
);

  // sums beyond the stored range, clipped to +-127
  logic sat_high;
  logic sat_low;

  always_comb begin
    sat_high = 1'b0;
    sat_low  = 1'b0;
    for (int k = 0; k < SHM_ROW_LLRS; k++) begin
      int total;
      total = int'($signed(old_llr[k])) + int'($signed(new_llr[k]));
      if (s1_live[k] && total > int'(SHM_LLR_MAX)) sat_high = 1'b1;
      if (s1_live[k] && total < -int'(SHM_LLR_MAX)) sat_low = 1'b1;
    end
  end

  repeat_saturate_high :
  cover property (@(posedge clk) disable iff (!rst_ni) s1_valid && s1_accumulate && sat_high);

  repeat_saturate_low :
  cover property (@(posedge clk) disable iff (!rst_ni) s1_valid && s1_accumulate && sat_low);

endmodule

bind shm_rrec_fill shm_cov_rrec u_cover (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .s1_valid     (s1_valid_q),
    .s1_accumulate(s1_accumulate_q),
    .s1_live      (s1_live_q),
    .old_llr      (rd_data_i),
    .new_llr      ({
        s1_llr_q[15], s1_llr_q[14], s1_llr_q[13], s1_llr_q[12],
        s1_llr_q[11], s1_llr_q[10], s1_llr_q[9],  s1_llr_q[8],
        s1_llr_q[7],  s1_llr_q[6],  s1_llr_q[5],  s1_llr_q[4],
        s1_llr_q[3],  s1_llr_q[2],  s1_llr_q[1],  s1_llr_q[0]
    })
);
