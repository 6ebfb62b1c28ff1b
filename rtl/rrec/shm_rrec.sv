// =============================================================================
// shm_rrec.sv
// Rate recovery into engine slots
// =============================================================================

module shm_rrec
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic            clk,
    input  logic            rst_ni,
    input  logic            req_valid_i,
    output logic            req_ready_o,
    input  shm_rrec_req_t   req_i,
    output logic            llr_rd_req_valid_o,
    input  logic            llr_rd_req_ready_i,
    output shm_dma_rd_req_t llr_rd_req_o,
    input  logic            llr_rd_rsp_valid_i,
    input  shm_dma_rd_rsp_t llr_rd_rsp_i,
    output logic            llr_wr_valid_o,
    output shm_llr_wr_t     llr_wr_o
);

  localparam int unsigned Lanes = SHM_ROW_LLRS;
  localparam int unsigned RowW = SHM_ROW_W - 1;

  // ===========================================================================
  // Jobs and buffers
  // ===========================================================================

  // Two buffers alternate: one fills from the DMA while the other is read
  // out into its slot. Requests are served in order.
  shm_rrec_req_t       job_q         [2];
  logic          [1:0] buf_busy_q;
  logic          [1:0] buf_full_q;
  logic          [1:0] buf_err_q;
  logic                fetch_buf_q;
  logic                beat_buf_q;
  logic                write_buf_q;
  logic                read_buf_q;
  logic                fetch_pend_q;
  logic          [1:0] outstanding_q;
  logic                reading_q;
  logic                accept;
  logic                fetch_issue;
  logic                beat_last;
  logic                fill_done;
  logic                fill_err;
  logic                read_start;
  logic                read_done;

  // Only one LLR fetch is outstanding at a time. The fill can take a second
  // fetch right behind the first, but two outstanding LLR reads have hung
  // top-level decodes with the present DMA, so that overlap stays off.
  assign req_ready_o = !fetch_pend_q && !buf_busy_q[fetch_buf_q] && outstanding_q == '0;
  assign accept      = req_valid_i && req_ready_o;
  assign fetch_issue = llr_rd_req_valid_o && llr_rd_req_ready_i;
  assign beat_last   = llr_rd_rsp_valid_i && llr_rd_rsp_i.last;
  assign read_start  = !reading_q && buf_full_q[read_buf_q];

  always_ff @(posedge clk) begin
    if (accept) begin
      job_q[fetch_buf_q] <= req_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_busy_q    <= '0;
      buf_full_q    <= '0;
      buf_err_q     <= '0;
      fetch_buf_q   <= 1'b0;
      beat_buf_q    <= 1'b0;
      write_buf_q   <= 1'b0;
      read_buf_q    <= 1'b0;
      fetch_pend_q  <= 1'b0;
      outstanding_q <= '0;
      reading_q     <= 1'b0;
    end else begin
      if (accept) begin
        buf_busy_q[fetch_buf_q] <= 1'b1;
        fetch_pend_q            <= 1'b1;
      end
      if (fetch_issue) begin
        fetch_pend_q <= 1'b0;
        fetch_buf_q  <= !fetch_buf_q;
      end
      outstanding_q <= outstanding_q + 2'(fetch_issue) - 2'(beat_last);
      if (llr_rd_rsp_valid_i) begin
        write_buf_q <= beat_buf_q;
      end
      if (beat_last) begin
        beat_buf_q <= !beat_buf_q;
      end
      if (fill_done) begin
        buf_full_q[write_buf_q] <= 1'b1;
        buf_err_q[write_buf_q]  <= fill_err;
      end
      if (read_start) begin
        buf_full_q[read_buf_q] <= 1'b0;
        reading_q              <= 1'b1;
      end
      if (read_done) begin
        buf_busy_q[read_buf_q] <= 1'b0;
        read_buf_q             <= !read_buf_q;
        reading_q              <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // LLR fetch
  // ===========================================================================

  // Every beat is taken as it arrives, so the read is issued at once.
  assign llr_rd_req_valid_o = fetch_pend_q;
  assign llr_rd_req_o.addr  = job_q[fetch_buf_q].llr_addr;
  assign llr_rd_req_o.len   = SHM_DMA_LEN_W'(job_q[fetch_buf_q].e);
  assign llr_rd_req_o.tag   = SHM_DMA_TAG_W'(fetch_buf_q);

  // ===========================================================================
  // Fill
  // ===========================================================================

  logic                            fill_rd_en;
  logic [ RowW-1:0]                fill_rd_row;
  logic                            fill_wr_en;
  logic [ RowW-1:0]                fill_wr_row;
  logic [Lanes-1:0][SHM_LLR_W-1:0] fill_wr_data;
  logic [Lanes-1:0][SHM_LLR_W-1:0] buf_rd_data  [2];

  shm_rrec_fill #(
      .CFG(CFG)
  ) u_fill (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .n_log_i     (job_q[beat_buf_q].n_log),
      .rm_mode_i   (job_q[beat_buf_q].rm_mode),
      .e_i         (job_q[beat_buf_q].e),
      .beat_valid_i(llr_rd_rsp_valid_i),
      .beat_i      (llr_rd_rsp_i),
      .rd_en_o     (fill_rd_en),
      .rd_row_o    (fill_rd_row),
      .rd_data_i   (buf_rd_data[write_buf_q]),
      .wr_en_o     (fill_wr_en),
      .wr_row_o    (fill_wr_row),
      .wr_data_o   (fill_wr_data),
      .done_o      (fill_done),
      .err_o       (fill_err)
  );

  // ===========================================================================
  // Read-out
  // ===========================================================================

  logic [Lanes-1:0]           read_rd_en;
  logic [Lanes-1:0][RowW-1:0] read_rd_row;

  shm_rrec_read #(
      .CFG(CFG)
  ) u_read (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .start_i       (read_start),
      .engine_i      (job_q[read_buf_q].engine),
      .slot_i        (job_q[read_buf_q].slot),
      .n_log_i       (job_q[read_buf_q].n_log),
      .rm_mode_i     (job_q[read_buf_q].rm_mode),
      .e_i           (job_q[read_buf_q].e),
      .err_i         (buf_err_q[read_buf_q]),
      .rd_en_o       (read_rd_en),
      .rd_row_o      (read_rd_row),
      .rd_data_i     (buf_rd_data[read_buf_q]),
      .llr_wr_valid_o(llr_wr_valid_o),
      .llr_wr_o      (llr_wr_o),
      .done_o        (read_done)
  );

  // ===========================================================================
  // Buffers
  // ===========================================================================

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    logic                       reading;
    logic [Lanes-1:0]           rd_en;
    logic [Lanes-1:0][RowW-1:0] rd_row;

    // a buffer is read out only once its fill is complete
    assign reading = (read_buf_q == 1'(b)) && reading_q;

    always_comb begin
      for (int k = 0; k < Lanes; k++) begin
        if (reading) begin
          rd_en[k]  = read_rd_en[k];
          rd_row[k] = read_rd_row[k];
        end else begin
          rd_en[k]  = fill_rd_en && (beat_buf_q == 1'(b));
          rd_row[k] = fill_rd_row;
        end
      end
    end

    shm_rrec_buf #(
        .CFG(CFG)
    ) u_buf (
        .clk      (clk),
        .rst_ni   (rst_ni),
        .wr_en_i  (fill_wr_en && (write_buf_q == 1'(b))),
        .wr_row_i (fill_wr_row),
        .wr_data_i(fill_wr_data),
        .rd_en_i  (rd_en),
        .rd_row_i (rd_row),
        .rd_data_o(buf_rd_data[b])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  request_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      llr_rd_req_valid_o && !llr_rd_req_ready_i |=> llr_rd_req_valid_o && $stable(
      llr_rd_req_o
  ));

  beats_only_when_fetching :
  assert property (@(posedge clk) disable iff (!rst_ni) llr_rd_rsp_valid_i |-> outstanding_q != '0);

  at_most_two_fetches :
  assert property (@(posedge clk) disable iff (!rst_ni) fetch_issue |-> outstanding_q < 2'd2);

  no_fill_while_reading :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fill_wr_en && reading_q |-> read_buf_q != write_buf_q);

  request_fields :
  assert property (@(posedge clk) disable iff (!rst_ni)
      accept |-> req_i.e != '0 && req_i.n_log >= 4'd5 && req_i.n_log <= 4'(CFG.dec_n_log_max));
`endif

endmodule
