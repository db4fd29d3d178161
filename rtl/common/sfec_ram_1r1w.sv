// Memory with one write port and one read port, mapped to flops or fakeregfile macros.
module sfec_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = unsigned'((Depth > 1) ? $clog2(Depth) : 1)
) (
    input  logic                 clk,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    Width-1:0] wdata,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    Width-1:0] rdata
);

  // MACRO CATALOGUE
  // Footprints in hundredths of a micron. The cost adds a 2 um halo and a fixed
  // per-macro charge so that a handful of large macros beats many small ones.
  localparam int unsigned FlopLimitBits = 4096;
  localparam int unsigned NumMacros = 3;
  localparam int unsigned MacroWords[NumMacros] = '{128, 64, 32};
  localparam int unsigned MacroBits[NumMacros] = '{64, 64, 46};
  localparam int unsigned MacroSizeX[NumMacros] = '{836, 836, 608};
  localparam int unsigned MacroSizeY[NumMacros] = '{3360, 2800, 1680};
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
      if (we) begin
        memory[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        read_data_q <= memory[raddr];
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

    logic [FullAddrWidth-1:0] write_address;
    logic [FullAddrWidth-1:0] read_address;
    logic [  PaddedWidth-1:0] write_data;
    logic [     RowWidth-1:0] write_row;
    logic [     RowWidth-1:0] read_row;
    logic [     RowWidth-1:0] read_row_q;
    logic [  PaddedWidth-1:0] row_data      [Rows];

    // Padding columns of the last tile are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PaddedWidth-1:0] selected_row;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      write_address = '0;
      write_address[AddrWidth-1:0] = waddr;
      read_address = '0;
      read_address[AddrWidth-1:0] = raddr;
      write_data = '0;
      write_data[Width-1:0] = wdata;
    end
    assign write_row = write_address[FullAddrWidth-1-:RowWidth];
    assign read_row  = read_address[FullAddrWidth-1-:RowWidth];

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = we && (write_row == RowWidth'(unsigned'(row)));
      assign row_read  = re && (read_row == RowWidth'(unsigned'(row)));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (Macro == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .wen_in   (row_write),
              .raddr_in (read_address[TileAddrWidth-1:0]),
              .waddr_in (write_address[TileAddrWidth-1:0]),
              .wdata_in (write_data[column*TileBits+:TileBits]),
              .wmask_in ({TileBits{1'b1}}),
              .rdata_out(row_data[row][column*TileBits+:TileBits])
          );
        end else if (Macro == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .wen_in   (row_write),
              .raddr_in (read_address[TileAddrWidth-1:0]),
              .waddr_in (write_address[TileAddrWidth-1:0]),
              .wdata_in (write_data[column*TileBits+:TileBits]),
              .wmask_in ({TileBits{1'b1}}),
              .rdata_out(row_data[row][column*TileBits+:TileBits])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .wen_in   (row_write),
              .raddr_in (read_address[TileAddrWidth-1:0]),
              .waddr_in (write_address[TileAddrWidth-1:0]),
              .wdata_in (write_data[column*TileBits+:TileBits]),
              .wmask_in ({TileBits{1'b1}}),
              .rdata_out(row_data[row][column*TileBits+:TileBits])
          );
        end
      end
    end

    // OUTPUT SELECT
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    assign selected_row = row_data[read_row_q];
    assign rdata = selected_row[Width-1:0];

  end

endmodule
