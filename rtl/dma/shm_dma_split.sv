// =============================================================================
// shm_dma_split.sv
// Per-client request splitting into AXI bursts
// =============================================================================

module shm_dma_split
  import shm_pkg::*;
#(
    // bursts end at every 2**BLOCK_W-beat boundary
    parameter  int unsigned BLOCK_W = 4,
    localparam int unsigned BeatW   = SHM_ADDR_W - 4,
    localparam int unsigned CountW  = SHM_DMA_LEN_W - 3
) (
    input  logic                     clk,
    input  logic                     rst_ni,
    input  logic                     enable_i,
    input  logic                     req_valid_i,
    output logic                     req_ready_o,
    input  logic [   SHM_ADDR_W-1:0] req_addr_i,
    input  logic [SHM_DMA_LEN_W-1:0] req_len_i,
    input  logic [SHM_DMA_TAG_W-1:0] req_tag_i,
    input  logic                     cancel_i,
    input  logic [SHM_DMA_TAG_W-1:0] cancel_tag_i,
    input  logic [SHM_DMA_TAG_W-1:0] cancel_mask_i,
    output logic                     burst_valid_o,
    input  logic                     burst_ready_i,
    output logic [        BeatW-1:0] burst_beat_o,
    output logic [      BLOCK_W-1:0] burst_len_o,
    output logic                     burst_first_o,
    output logic                     burst_last_o,
    output logic [              3:0] req_offset_o,
    output logic [              3:0] req_end_o,
    output logic [       CountW-1:0] req_beats_o,
    output logic                     req_extra_o,
    output logic [SHM_DMA_TAG_W-1:0] req_tag_o,
    output logic                     burst_cancel_o
);

  // ===========================================================================
  // Cancel
  // ===========================================================================

  // A cancel drops every matching request whose first burst has not been
  // issued: the one on the port, which is taken, and the ones in both stages.
  // It does so also in the cycle after reset, so that the client and the DMA
  // always agree on what was dropped.
  function automatic logic tag_match(input logic [SHM_DMA_TAG_W-1:0] tag,
                                     input logic [SHM_DMA_TAG_W-1:0] value,
                                     input logic [SHM_DMA_TAG_W-1:0] mask);
    return ((tag ^ value) & mask) == '0;
  endfunction

  // ===========================================================================
  // Request stage
  // ===========================================================================

  logic                     req_valid_q;
  logic [        BeatW-1:0] req_beat_q;
  logic [              3:0] req_offset_q;
  logic [              3:0] req_end_q;
  logic [       CountW-1:0] req_beats_q;
  logic                     req_extra_q;
  logic [SHM_DMA_TAG_W-1:0] req_tag_q;

  logic [  SHM_DMA_LEN_W:0] span;
  logic                     extra;
  logic                     take;
  logic                     load;
  logic                     port_drop;
  logic                     req_drop;
  logic                     req_free;

  // Span is the offset of the last byte from the first beat start. The
  // request needs one AXI beat more than data beats when the low nibbles of
  // the offset and the length minus one carry.
  assign span        = {1'b0, req_len_i} + (SHM_DMA_LEN_W + 1)'(req_addr_i[3:0]) - 1'b1;
  assign extra       = {1'b0, req_len_i[3:0] - 4'd1} + {1'b0, req_addr_i[3:0]} >= 5'd16;
  assign port_drop   = cancel_i && tag_match(req_tag_i, cancel_tag_i, cancel_mask_i);
  assign req_drop    = cancel_i && req_valid_q && tag_match(req_tag_q, cancel_tag_i, cancel_mask_i);
  assign req_free    = !req_valid_q || load || req_drop;
  assign req_ready_o = port_drop || (enable_i && req_free);
  assign take        = req_valid_i && enable_i && req_free && !port_drop;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_free) begin
      req_valid_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      req_beat_q   <= req_addr_i[SHM_ADDR_W-1:4];
      req_offset_q <= req_addr_i[3:0];
      req_end_q    <= span[3:0];
      req_beats_q  <= span[SHM_DMA_LEN_W:4];
      req_extra_q  <= extra;
      req_tag_q    <= req_tag_i;
    end
  end

  // ===========================================================================
  // Burst stage
  // ===========================================================================

  // The first burst runs to the next block boundary and every later one
  // starts on one, so no burst is over one block or crosses 4 KB.
  logic                     burst_valid_q;
  logic [        BeatW-1:0] beat_q;
  logic [       CountW-1:0] left_q;
  logic                     first_q;
  logic [              3:0] offset_q;
  logic [              3:0] end_q;
  logic [       CountW-1:0] beats_q;
  logic                     extra_q;
  logic [SHM_DMA_TAG_W-1:0] tag_q;

  logic [      BLOCK_W-1:0] seg_m1;
  logic                     seg_last;
  logic                     burst_take;
  logic                     burst_drop;
  logic                     next_valid;

  assign seg_m1 = '1 - beat_q[BLOCK_W-1:0];
  assign seg_last = left_q <= CountW'(seg_m1);
  assign burst_take = burst_valid_q && burst_ready_i;
  assign burst_drop = cancel_i && burst_valid_q && first_q && tag_match(
      tag_q, cancel_tag_i, cancel_mask_i
  );
  assign load = !burst_valid_q || (burst_take && seg_last) || burst_drop;
  assign next_valid = req_valid_q && !req_drop;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
    end else if (load) begin
      burst_valid_q <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load && next_valid) begin
      beat_q   <= req_beat_q;
      left_q   <= req_beats_q;
      first_q  <= 1'b1;
      offset_q <= req_offset_q;
      end_q    <= req_end_q;
      beats_q  <= req_beats_q;
      extra_q  <= req_extra_q;
      tag_q    <= req_tag_q;
    end else if (burst_take && !seg_last) begin
      beat_q  <= {beat_q[BeatW-1:BLOCK_W] + 1'b1, BLOCK_W'(0)};
      left_q  <= left_q + CountW'(beat_q[BLOCK_W-1:0]) - CountW'(2 ** BLOCK_W);
      first_q <= 1'b0;
    end
  end

  assign burst_valid_o  = burst_valid_q;
  assign burst_beat_o   = beat_q;
  assign burst_len_o    = seg_last ? left_q[BLOCK_W-1:0] : seg_m1;
  assign burst_first_o  = first_q;
  assign burst_last_o   = seg_last;
  assign req_offset_o   = offset_q;
  assign req_end_o      = end_q;
  assign req_beats_o    = beats_q;
  assign req_extra_o    = extra_q;
  assign req_tag_o      = tag_q;
  assign burst_cancel_o = burst_drop;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  request_length :
  assert property (@(posedge clk) disable iff (!rst_ni) take |-> req_len_i != '0);

  burst_in_block :
  assert property (@(posedge clk) disable iff (!rst_ni)
      burst_valid_o |-> {1'b0, burst_beat_o[BLOCK_W-1:0]} + {1'b0, burst_len_o}
      <= (BLOCK_W + 1)'(2 ** BLOCK_W - 1));

  // a burst is held until taken, unless a cancel drops its request first
  burst_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      burst_valid_o && !burst_ready_i && !burst_drop |=> burst_valid_o && $stable(burst_beat_o)
      && $stable(burst_len_o) && $stable(burst_first_o));

  dropped_burst_not_taken :
  assert property (@(posedge clk) disable iff (!rst_ni) burst_drop |-> !burst_ready_i);

  // nothing that matched the cancel is left in either stage
  logic [SHM_DMA_TAG_W-1:0] cancel_tag_q;
  logic [SHM_DMA_TAG_W-1:0] cancel_mask_q;

  always_ff @(posedge clk) begin
    cancel_tag_q  <= cancel_tag_i;
    cancel_mask_q <= cancel_mask_i;
  end

  cancel_leaves_no_match :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cancel_i |=> !(req_valid_q && tag_match(req_tag_q, cancel_tag_q, cancel_mask_q))
      && !(burst_valid_q && first_q && tag_match(tag_q, cancel_tag_q, cancel_mask_q)));
  // verilog_format: on
`endif

endmodule
