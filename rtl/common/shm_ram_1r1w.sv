// =============================================================================
// shm_ram_1r1w.sv
// One-read one-write RAM wrapper with macro mapping
// =============================================================================

module shm_ram_1r1w #(
    parameter  int unsigned DEPTH        = 32,
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned MASK_W       = 1,
    parameter  bit          FORCE_MACROS = 1'b0,
    localparam int unsigned AddrW        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ AddrW-1:0] wr_addr_i,
    input  logic [MASK_W-1:0] wr_mask_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ AddrW-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // Reads take one cycle. A read of the address written in the same cycle
  // returns the old word, in both the flop and the macro mapping. The read
  // data holds until the next read.

  // ===========================================================================
  // Mapping
  // ===========================================================================

`ifdef SHM_ASAP7_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = FORCE_MACROS;
`endif

  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned Bits = DEPTH * WIDTH;
  localparam int unsigned LaneW = WIDTH / MASK_W;

  // The smallest register file that holds the depth, deeper instances tile
  // 128-word macros. Below half a macro's depth the macro would be mostly
  // empty, so such instances stay in flops.
  localparam int unsigned MacroDepth = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : (DEPTH >= 16) ? 32 : 0;
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam bit UseMacros = MacrosEnabled && (Bits > FlopMaxBits) && (MacroDepth != 0);

  if (UseMacros) begin : g_macros

    // =========================================================================
    // Macro tiles
    // =========================================================================

    // bit-wise write mask
    logic [WIDTH-1:0] wr_bits;

    always_comb begin
      for (int lane = 0; lane < MASK_W; lane++) begin
        wr_bits[lane*LaneW+:LaneW] = {LaneW{wr_mask_i[lane]}};
      end
    end

    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadW = Rows > 1 ? AddrW : MacroAddrW;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowsPad = 2 ** RowW;

    logic [Columns*MacroWidth-1:0] wr_data_pad;
    logic [Columns*MacroWidth-1:0] wr_bits_pad;
    logic [Columns*MacroWidth-1:0] rd_rows     [RowsPad];
    logic [              PadW-1:0] wr_addr_pad;
    logic [              PadW-1:0] rd_addr_pad;
    logic [              RowW-1:0] wr_row;
    logic [              RowW-1:0] rd_row;

    assign wr_data_pad = (Columns * MacroWidth)'(wr_data_i);
    assign wr_bits_pad = (Columns * MacroWidth)'(wr_bits);
    assign wr_addr_pad = PadW'(wr_addr_i);
    assign rd_addr_pad = PadW'(rd_addr_i);

    if (Rows > 1) begin : g_row_select
      assign wr_row = RowW'(wr_addr_pad >> MacroAddrW);
      assign rd_row = RowW'(rd_addr_pad >> MacroAddrW);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        shm_ram_macro_1r1w #(
            .DEPTH(MacroDepth),
            .WIDTH(MacroWidth)
        ) u_macro (
            .clk      (clk),
            .wr_en_i  (wr_en_i && (wr_row == RowW'(r))),
            .wr_addr_i(wr_addr_pad[MacroAddrW-1:0]),
            .wr_data_i(wr_data_pad[c*MacroWidth+:MacroWidth]),
            .wr_mask_i(wr_bits_pad[c*MacroWidth+:MacroWidth]),
            .rd_en_i  (rd_en_i && (rd_row == RowW'(r))),
            .rd_addr_i(rd_addr_pad[MacroAddrW-1:0]),
            .rd_data_o(rd_rows[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // unused row slots read as zero
    for (genvar r = Rows; r < RowsPad; r++) begin : g_pad
      assign rd_rows[r] = '0;
    end

    if (Rows > 1) begin : g_read_select
      logic [RowW-1:0] rd_row_q;

      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_row_q <= '0;
        end else if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data_o = rd_rows[rd_row_q][WIDTH-1:0];
    end else begin : g_read_direct
      assign rd_data_o = rd_rows[0][WIDTH-1:0];
    end

  end else begin : g_flops

    // =========================================================================
    // Flop slices
    // =========================================================================

    // Split into slices of at most FlopMaxBits, by width first and by depth
    // only past 4,096 words.
    localparam int unsigned SliceDepth = (DEPTH > FlopMaxBits) ? FlopMaxBits : DEPTH;
    localparam int unsigned SliceWidthRaw = FlopMaxBits / SliceDepth;
    // Masked RAMs cut slices at lane boundaries where a lane fits in one
    // slice, else they fall back to bit-wise write enables.
    localparam bit ByLanes = (MASK_W > 1) && (SliceWidthRaw >= LaneW);
    localparam int unsigned SliceWidthLanes = (SliceWidthRaw / LaneW) * LaneW;
    localparam int unsigned SliceWidthAny = ByLanes ? SliceWidthLanes : SliceWidthRaw;
    localparam int unsigned SliceWidth = (SliceWidthAny > WIDTH) ? WIDTH : SliceWidthAny;
    localparam int unsigned Rows = (DEPTH + SliceDepth - 1) / SliceDepth;
    localparam int unsigned Columns = (WIDTH + SliceWidth - 1) / SliceWidth;
    localparam int unsigned SliceAddrW = (SliceDepth > 1) ? $clog2(SliceDepth) : 1;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowsPad = 2 ** RowW;
    localparam bit SliceFull = (2 ** SliceAddrW) == SliceDepth;

    logic [WIDTH-1:0] rd_rows[RowsPad];
    logic [ RowW-1:0] wr_row;
    logic [ RowW-1:0] rd_row;

    if (Rows > 1) begin : g_row_select
      assign wr_row = RowW'(wr_addr_i >> SliceAddrW);
      assign rd_row = RowW'(rd_addr_i >> SliceAddrW);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        localparam int unsigned Low = c * SliceWidth;
        localparam int unsigned High = ((Low + SliceWidth) > WIDTH) ? WIDTH - 1 : Low + SliceWidth - 1;

        logic [High-Low:0] storage   [SliceDepth];
        logic [High-Low:0] rd_data_q;
        logic [High-Low:0] rd_word;

        // A depth that is no power of two is read through a mux over the
        // words that exist, so that no read can pass the end of the array.
        if (SliceFull) begin : g_read_index
          assign rd_word = storage[rd_addr_i[SliceAddrW-1:0]];
        end else begin : g_read_mux
          always_comb begin
            rd_word = '0;
            for (int word = 0; word < SliceDepth; word++) begin
              if (rd_addr_i[SliceAddrW-1:0] == SliceAddrW'(word)) begin
                rd_word = storage[word];
              end
            end
          end
        end

        // Lanes are written one by one rather than merged with the old word,
        // which would read past the end of a depth that is no power of two.
        if (MASK_W == 1) begin : g_whole
          always_ff @(posedge clk) begin
            if (wr_en_i && wr_mask_i[0] && (wr_row == RowW'(r))) begin
              storage[wr_addr_i[SliceAddrW-1:0]] <= wr_data_i[High:Low];
            end
          end
        end else if (ByLanes) begin : g_lanes
          always_ff @(posedge clk) begin
            if (wr_en_i && (wr_row == RowW'(r))) begin
              for (int lane = Low / LaneW; lane <= High / LaneW; lane++) begin
                if (wr_mask_i[lane]) begin
                  storage[wr_addr_i[SliceAddrW-1:0]][lane*LaneW-Low+:LaneW] <=
                      wr_data_i[lane*LaneW+:LaneW];
                end
              end
            end
          end
        end else begin : g_bits
          logic [High-Low:0] wr_bits;

          always_comb begin
            for (int b = Low; b <= High; b++) begin
              wr_bits[b-Low] = wr_mask_i[b/LaneW];
            end
          end

          always_ff @(posedge clk) begin
            if (wr_en_i && (wr_row == RowW'(r))) begin
              for (int b = 0; b <= High - Low; b++) begin
                if (wr_bits[b]) begin
                  storage[wr_addr_i[SliceAddrW-1:0]][b] <= wr_data_i[Low+b];
                end
              end
            end
          end
        end

        always_ff @(posedge clk) begin
          if (rd_en_i && (rd_row == RowW'(r))) begin
            rd_data_q <= rd_word;
          end
        end

        assign rd_rows[r][High:Low] = rd_data_q;
      end
    end

    // unused row slots read as zero
    for (genvar r = Rows; r < RowsPad; r++) begin : g_pad
      assign rd_rows[r] = '0;
    end

    if (Rows > 1) begin : g_read_select
      logic [RowW-1:0] rd_row_q;

      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_row_q <= '0;
        end else if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data_o = rd_rows[rd_row_q];
    end else begin : g_read_direct
      assign rd_data_o = rd_rows[0];
    end

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (LaneW * MASK_W != WIDTH) begin : g_bad_mask
    $fatal(1, "shm_ram_1r1w: WIDTH must be a multiple of MASK_W");
  end

  wr_addr_range :
  assert property (@(posedge clk) disable iff (!rst_ni) wr_en_i |-> 32'(wr_addr_i) < DEPTH);

  rd_addr_range :
  assert property (@(posedge clk) disable iff (!rst_ni) rd_en_i |-> 32'(rd_addr_i) < DEPTH);
`endif

endmodule
