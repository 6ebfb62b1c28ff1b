// =============================================================================
// shm_enc_out_pkg.sv
// Encoder output half types and tables
// =============================================================================

package shm_enc_out_pkg;
  import shm_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  // T runs from 1 to 128, a row or column index to 127, a chunk holds 0 to 32
  // bits, and a block writes up to 1,024 bytes in up to 65 beats.
  localparam int unsigned SHM_ENC_OUT_WORDS       = SHM_ENC_N_MAX / SHM_ENC_WORD_W;
  localparam int unsigned SHM_ENC_OUT_WORD_IDX_W  = $clog2(SHM_ENC_OUT_WORDS);
  localparam int unsigned SHM_ENC_OUT_POS_W       = $clog2(SHM_ENC_N_MAX);
  localparam int unsigned SHM_ENC_OUT_T_MAX       = 128;
  localparam int unsigned SHM_ENC_OUT_T_W         = 8;
  localparam int unsigned SHM_ENC_OUT_LINE_W      = 7;
  localparam int unsigned SHM_ENC_OUT_BANKS       = 32;
  localparam int unsigned SHM_ENC_OUT_BANK_DEPTH  = 512;
  localparam int unsigned SHM_ENC_OUT_BANK_ADDR_W = $clog2(SHM_ENC_OUT_BANK_DEPTH);
  localparam int unsigned SHM_ENC_OUT_CHUNK_W     = 6;
  localparam int unsigned SHM_ENC_OUT_LEN_W       = 11;
  localparam int unsigned SHM_ENC_OUT_BEATS_W     = 7;
  localparam int unsigned SHM_ENC_OUT_JOBS        = 4;
  localparam int unsigned SHM_ENC_OUT_TAG_W       = $clog2(SHM_ENC_OUT_JOBS);

  // ===========================================================================
  // Internal records
  // ===========================================================================

  // block header with the figures derived for the later stages
  typedef struct packed {
    shm_job_id_t                  job;
    logic                         err;
    logic                         first;
    logic                         last;
    logic [SHM_N_LOG_W-1:0]       n_log;
    logic [SHM_E_W-1:0]           e_r;
    logic [SHM_ENC_OUT_POS_W-1:0] offset;    // circular buffer position of e_0
    logic [SHM_ENC_OUT_T_W-1:0]   t;
    logic [SHM_ADDR_W-1:0]        seg_addr;  // first byte written for this block
    logic [SHM_ENC_OUT_LEN_W-1:0] seg_len;   // bytes written for this block
  } shm_enc_out_ctx_t;

  // output bytes of one block, or the close of a job without output
  typedef struct packed {
    logic [SHM_ENC_OUT_TAG_W-1:0] tag;
    logic [SHM_ADDR_W-1:0]        addr;
    logic [SHM_ENC_OUT_LEN_W-1:0] len;
    logic                         job_last;
    logic                         read_err;
  } shm_enc_out_seg_t;

  // triangle column chunk, bit 0 first
  typedef struct packed {
    logic [SHM_ENC_WORD_W-1:0]      data;
    logic [SHM_ENC_OUT_CHUNK_W-1:0] count;
    logic                           last;
  } shm_enc_out_piece_t;

  // ===========================================================================
  // Tables
  // ===========================================================================

  // code word index of circular buffer position n for N = 2^n_log
  function automatic int unsigned shm_enc_out_subblock_src(int unsigned n, int unsigned n_log);
    int unsigned size;
    size = 1 << (n_log - 5);
    return int'(SHM_SUBBLOCK_PATTERN[n/size]) * size + n % size;
  endfunction

  // smallest T with T (T + 1) / 2 >= e, for e of 1 to 8,192
  function automatic logic [SHM_ENC_OUT_T_W-1:0] shm_enc_out_triangle_side(
      input logic [SHM_E_W-1:0] e);
    logic [SHM_ENC_OUT_T_MAX-1:0] above;
    logic [  SHM_ENC_OUT_T_W-2:0] index;

    // above[t] is set when t (t + 1) / 2 < e, a thermometer code
    for (int t = 0; t < SHM_ENC_OUT_T_MAX; t++) begin
      above[t] = e > SHM_E_W'(t * (t + 1) / 2);
    end

    // the highest set position, found by halving
    index = '0;
    for (int b = SHM_ENC_OUT_T_W - 2; b >= 0; b--) begin
      if (above[index|(SHM_ENC_OUT_T_W-1)'(1<<b)]) begin
        index = index | (SHM_ENC_OUT_T_W - 1)'(1 << b);
      end
    end
    return {1'b0, index} + 1'b1;
  endfunction

endpackage
