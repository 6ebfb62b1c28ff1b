// =============================================================================
// shm_ram_1rw.sv
// Single-port RAM wrapper with macro mapping
// =============================================================================

module shm_ram_1rw #(
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned WIDTH        = 32,
    parameter  bit          FORCE_MACROS = 1'b0,
    localparam int unsigned AddrW        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    output logic [WIDTH-1:0] rd_data_o
);

  // An access with wr_en_i low is a read, and its data appears one cycle
  // later. The read data holds through writes until the next read.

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

  // Macro depth: the smallest that holds the instance, with 256-word tiles
  // for 257 to 1,023 words because a 2,048-word macro would be half empty.
  localparam int unsigned MacroDepth =
      (DEPTH >= 1024) ? 2048 :
      (DEPTH > 128)   ? 256 :
      (DEPTH > 64)    ? 128 :
      (DEPTH >= 32)   ? 64 : 0;

  // Widths available at that depth
  localparam int unsigned Shapes = 4;
  localparam int unsigned ShapeWidth[4][4] = '{
      '{21, 25, 28, 256},
      '{64, 64, 64, 64},
      '{32, 34, 256, 256},
      '{39, 39, 39, 39}
  };
  localparam int unsigned DepthIndex = (MacroDepth == 64) ? 0 : (MacroDepth == 128) ? 1 : (MacroDepth == 256) ? 2 : 3;

  // Pick the width that wastes the fewest bits, the wider one on a tie
  function automatic int unsigned pick_width();
    int unsigned best;
    int unsigned best_bits;
    best      = ShapeWidth[DepthIndex][0];
    best_bits = ((WIDTH + best - 1) / best) * best;
    for (int s = 1; s < Shapes; s++) begin
      int unsigned w;
      int unsigned bits;
      w    = ShapeWidth[DepthIndex][s];
      bits = ((WIDTH + w - 1) / w) * w;
      if (bits < best_bits || (bits == best_bits && w > best)) begin
        best      = w;
        best_bits = bits;
      end
    end
    return best;
  endfunction

  localparam int unsigned MacroWidth = pick_width();
  localparam bit UseMacros = MacrosEnabled && (Bits > FlopMaxBits) && (MacroDepth != 0);

  if (UseMacros) begin : g_macros

    // =========================================================================
    // Macro tiles
    // =========================================================================

    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadW = Rows > 1 ? AddrW : MacroAddrW;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowsPad = 2 ** RowW;

    logic [Columns*MacroWidth-1:0] wr_data_pad;
    logic [Columns*MacroWidth-1:0] rd_rows     [RowsPad];
    logic [              PadW-1:0] addr_pad;
    logic [              RowW-1:0] row;

    assign wr_data_pad = (Columns * MacroWidth)'(wr_data_i);
    assign addr_pad    = PadW'(addr_i);

    if (Rows > 1) begin : g_row_select
      assign row = RowW'(addr_pad >> MacroAddrW);
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        shm_ram_macro_1rw #(
            .DEPTH(MacroDepth),
            .WIDTH(MacroWidth)
        ) u_macro (
            .clk      (clk),
            .en_i     (en_i && (row == RowW'(r))),
            .wr_en_i  (wr_en_i),
            .addr_i   (addr_pad[MacroAddrW-1:0]),
            .wr_data_i(wr_data_pad[c*MacroWidth+:MacroWidth]),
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
        end else if (en_i && !wr_en_i) begin
          rd_row_q <= row;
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

    localparam int unsigned SliceDepth = (DEPTH > FlopMaxBits) ? FlopMaxBits : DEPTH;
    localparam int unsigned SliceWidthRaw = FlopMaxBits / SliceDepth;
    localparam int unsigned SliceWidth = (SliceWidthRaw > WIDTH) ? WIDTH : SliceWidthRaw;
    localparam int unsigned Rows = (DEPTH + SliceDepth - 1) / SliceDepth;
    localparam int unsigned Columns = (WIDTH + SliceWidth - 1) / SliceWidth;
    localparam int unsigned SliceAddrW = (SliceDepth > 1) ? $clog2(SliceDepth) : 1;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowsPad = 2 ** RowW;
    localparam bit SliceFull = (2 ** SliceAddrW) == SliceDepth;

    logic [WIDTH-1:0] rd_rows[RowsPad];
    logic [ RowW-1:0] row;

    if (Rows > 1) begin : g_row_select
      assign row = RowW'(addr_i >> SliceAddrW);
    end else begin : g_one_row
      assign row = '0;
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
          assign rd_word = storage[addr_i[SliceAddrW-1:0]];
        end else begin : g_read_mux
          always_comb begin
            rd_word = '0;
            for (int word = 0; word < SliceDepth; word++) begin
              if (addr_i[SliceAddrW-1:0] == SliceAddrW'(word)) begin
                rd_word = storage[word];
              end
            end
          end
        end

        always_ff @(posedge clk) begin
          if (en_i && (row == RowW'(r))) begin
            if (wr_en_i) begin
              storage[addr_i[SliceAddrW-1:0]] <= wr_data_i[High:Low];
            end else begin
              rd_data_q <= rd_word;
            end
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
        end else if (en_i && !wr_en_i) begin
          rd_row_q <= row;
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
  addr_range :
  assert property (@(posedge clk) disable iff (!rst_ni) en_i |-> 32'(addr_i) < DEPTH);
`endif

endmodule
