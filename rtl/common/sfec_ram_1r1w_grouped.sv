// Wide 1R1W memory built of groups, each with its inputs registered beside its tiles.
module sfec_ram_1r1w_grouped #(
    parameter  int unsigned Width      = 512,
    parameter  int unsigned Depth      = 1024,
    parameter  int unsigned GroupWidth = 64,
    parameter  int unsigned GroupDepth = Depth,
    localparam int unsigned AddrWidth  = unsigned'((Depth > 1) ? $clog2(Depth) : 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    Width-1:0] wdata,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    Width-1:0] rdata
);

  localparam int unsigned Columns = (Width + GroupWidth - 1) / GroupWidth;
  localparam int unsigned Banks = (Depth + GroupDepth - 1) / GroupDepth;
  localparam int unsigned GroupAddrWidth = $clog2(GroupDepth);
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;

  // Banks are selected by the address bits above the group's own
  if (Banks > 1 && GroupDepth != 2 ** GroupAddrWidth) begin : g_bank_depth_check
    $error("GroupDepth must be a power of two when it is less than Depth");
  end

  logic [Banks-1:0][Width-1:0] bank_rdata;
  logic [BankWidth-1:0] write_bank;
  logic [BankWidth-1:0] read_bank;

  if (Banks > 1) begin : g_banks
    logic [BankWidth-1:0] read_bank_q;

    assign write_bank = BankWidth'(waddr >> GroupAddrWidth);
    assign read_bank  = BankWidth'(raddr >> GroupAddrWidth);

    // OUTPUT SELECT
    always_ff @(posedge clk) begin
      if (re) begin
        read_bank_q <= read_bank;
      end
    end

    assign rdata = bank_rdata[read_bank_q];

  end else begin : g_one_bank
    assign write_bank = '0;
    assign read_bank  = '0;
    assign rdata      = bank_rdata[0];
  end

  // GROUPS
  // A group takes write data only with its write enable. Groups that share their write
  // data, in two banks here or in two memories on one bus, would otherwise have their
  // data registers merged by synthesis into one set that drives the tiles of all.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = we && (write_bank == BankWidth'(unsigned'(bank)));
    assign bank_read  = re && (read_bank == BankWidth'(unsigned'(bank)));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      localparam int unsigned Low = column * GroupWidth;
      localparam int unsigned Bits = (Width - Low < GroupWidth) ? Width - Low : GroupWidth;

      sfec_ram_1r1w_group #(
          .Width(Bits),
          .Depth(GroupDepth)
      ) u_group (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_enable (bank_write),
          .write_address(waddr[GroupAddrWidth-1:0]),
          .write_data   (wdata[Low+:Bits] & {Bits{bank_write}}),
          .read_enable  (bank_read),
          .read_address (raddr[GroupAddrWidth-1:0]),
          .read_data    (bank_rdata[bank][Low+:Bits])
      );
    end
  end

endmodule
