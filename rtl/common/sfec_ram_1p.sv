// Single-port memory, mapped to flops or fakeram7 macros.
module sfec_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = unsigned'((Depth > 1) ? $clog2(Depth) : 1)
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  // MACRO CATALOGUE
  // Footprints in hundredths of a micron. The cost adds a 2 um halo and a fixed
  // per-macro charge so that a handful of large macros beats many small ones.
  localparam int unsigned FlopLimitBits = 4096;
  localparam int unsigned NumMacros = 9;
  localparam int unsigned MacroWords[NumMacros] = '{256, 64, 128, 2048, 256, 256, 64, 64, 64};
  localparam int unsigned MacroBits[NumMacros] = '{256, 256, 64, 39, 32, 34, 21, 25, 28};
  localparam int unsigned MacroSizeX[NumMacros] = '{
      3325,
      3325,
      1672,
      2033,
      836,
      893,
      551,
      1311,
      1463
  };
  localparam int unsigned MacroSizeY[NumMacros] = '{
      8400,
      4680,
      2160,
      16660,
      4200,
      4200,
      1120,
      600,
      600
  };
  localparam int unsigned IndexWidth = $clog2(NumMacros);
  localparam longint unsigned HaloSize = 400;
  localparam longint unsigned MacroCharge = 2000000;

  function automatic longint unsigned tiling_cost(logic [IndexWidth-1:0] index);
    longint unsigned width;
    longint unsigned depth;
    longint unsigned words;
    longint unsigned bits;
    longint unsigned tiles;
    longint unsigned footprint;
    width = 64'(Width);
    depth = 64'(Depth);
    words = 64'(MacroWords[index]);
    bits = 64'(MacroBits[index]);
    tiles = ((width + bits - 1) / bits) * ((depth + words - 1) / words);
    footprint = (64'(MacroSizeX[index]) + HaloSize) * (64'(MacroSizeY[index]) + HaloSize);
    return tiles * (footprint + MacroCharge);
  endfunction

  function automatic int unsigned cheapest_macro();
    int unsigned best;
    best = 0;
    for (int unsigned index = 1; index < NumMacros; index++) begin
      if (tiling_cost(IndexWidth'(index)) < tiling_cost(IndexWidth'(best))) begin
        best = index;
      end
    end
    return best;
  endfunction

  if (Width * Depth <= FlopLimitBits) begin : g_flops

    // FLOP ARRAY
    logic [Width-1:0] memory[Depth];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_data_q <= memory[addr];
      end
    end

    assign rdata = read_data_q;

  end else begin : g_macros

    // TILING
    localparam int unsigned Macro = cheapest_macro();
    localparam int unsigned TileWords = MacroWords[Macro];
    localparam int unsigned TileBits = MacroBits[Macro];
    localparam int unsigned TileAddrWidth = $clog2(TileWords);
    localparam int unsigned Columns = (Width + TileBits - 1) / TileBits;
    localparam int unsigned Rows = (Depth + TileWords - 1) / TileWords;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrWidth = TileAddrWidth + RowWidth;
    localparam int unsigned PaddedWidth = Columns * TileBits;

    logic [FullAddrWidth-1:0] full_address;
    logic [  PaddedWidth-1:0] write_data;
    logic [     RowWidth-1:0] row_select;
    logic [     RowWidth-1:0] read_row_q;
    logic [  PaddedWidth-1:0] row_data     [Rows];

    // Padding columns of the last tile are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PaddedWidth-1:0] selected_row;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      full_address = '0;
      full_address[AddrWidth-1:0] = addr;
      write_data = '0;
      write_data[Width-1:0] = wdata;
    end
    assign row_select = full_address[FullAddrWidth-1-:RowWidth];

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_enable;

      assign row_enable = en && (row_select == RowWidth'(unsigned'(row)));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (Macro == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(full_address[TileAddrWidth-1:0]),
              .wd_in  (write_data[column*TileBits+:TileBits]),
              .rd_out (row_data[row][column*TileBits+:TileBits])
          );
        end else if (Macro == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(full_address[TileAddrWidth-1:0]),
              .wd_in  (write_data[column*TileBits+:TileBits]),
              .rd_out (row_data[row][column*TileBits+:TileBits])
          );
        end else if (Macro == 2) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(full_address[TileAddrWidth-1:0]),
              .wd_in  (write_data[column*TileBits+:TileBits]),
              .rd_out (row_data[row][column*TileBits+:TileBits])
          );
        end else if (Macro == 3) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(full_address[TileAddrWidth-1:0]),
              .wd_in  (write_data[column*TileBits+:TileBits]),
              .rd_out (row_data[row][column*TileBits+:TileBits])
          );
        end else if (Macro == 4) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(full_address[TileAddrWidth-1:0]),
              .wd_in  (write_data[column*TileBits+:TileBits]),
              .rd_out (row_data[row][column*TileBits+:TileBits])
          );
        end else if (Macro == 5) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(full_address[TileAddrWidth-1:0]),
              .wd_in  (write_data[column*TileBits+:TileBits]),
              .rd_out (row_data[row][column*TileBits+:TileBits])
          );
        end else if (Macro == 6) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(full_address[TileAddrWidth-1:0]),
              .wd_in  (write_data[column*TileBits+:TileBits]),
              .rd_out (row_data[row][column*TileBits+:TileBits])
          );
        end else if (Macro == 7) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(full_address[TileAddrWidth-1:0]),
              .wd_in  (write_data[column*TileBits+:TileBits]),
              .rd_out (row_data[row][column*TileBits+:TileBits])
          );
        end else begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(full_address[TileAddrWidth-1:0]),
              .wd_in  (write_data[column*TileBits+:TileBits]),
              .rd_out (row_data[row][column*TileBits+:TileBits])
          );
        end
      end
    end

    // OUTPUT SELECT
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row_select;
      end
    end

    assign selected_row = row_data[read_row_q];
    assign rdata = selected_row[Width-1:0];

  end

endmodule
