// =============================================================================
// shm_scl_fg.sv
// Row of f and g node elements for one path
// =============================================================================

module shm_scl_fg
  import shm_pkg::*;
#(
    parameter int unsigned WIDTH = 32
) (
    input  logic [WIDTH-1:0][SHM_LLR_W-1:0] upper_i,
    input  logic [WIDTH-1:0][SHM_LLR_W-1:0] lower_i,
    input  logic [WIDTH-1:0]                sum_i,
    input  logic                            g_i,
    output logic [WIDTH-1:0][SHM_LLR_W-1:0] llr_o
);

  typedef logic signed [SHM_LLR_W-1:0] llr_t;

  // f(a, b) = sign(a) sign(b) min(|a|, |b|), sign of zero positive
  function automatic llr_t f_node(input llr_t a, input llr_t b);
    llr_t mag_a;
    llr_t mag_b;
    llr_t mag;
    mag_a = a[SHM_LLR_W-1] ? -a : a;
    mag_b = b[SHM_LLR_W-1] ? -b : b;
    mag   = (mag_a < mag_b) ? mag_a : mag_b;
    return (a[SHM_LLR_W-1] ^ b[SHM_LLR_W-1]) ? -mag : mag;
  endfunction

  // g(a, b, s) = b + a or b - a, saturated to +/-127
  function automatic llr_t g_node(input llr_t a, input llr_t b, input logic s);
    logic signed [SHM_LLR_W:0] sum;
    sum = s ? ({b[SHM_LLR_W-1], b} - {a[SHM_LLR_W-1], a}) : ({b[SHM_LLR_W-1], b} + {a[SHM_LLR_W-1], a});
    if (sum > 9'sd127) begin
      return 8'sd127;
    end
    if (sum < -9'sd127) begin
      return -8'sd127;
    end
    return sum[SHM_LLR_W-1:0];
  endfunction

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      llr_o[i] = g_i ? g_node(lower_i[i], upper_i[i], sum_i[i]) : f_node(lower_i[i], upper_i[i]);
    end
  end

endmodule
