// One group of a wide 1R1W memory, with its inputs registered beside its tiles.
module sfec_ram_1r1w_group #(
    parameter  int unsigned Width     = 256,
    parameter  int unsigned Depth     = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 write_enable,
    input  logic [AddrWidth-1:0] write_address,
    input  logic [    Width-1:0] write_data,
    input  logic                 read_enable,
    input  logic [AddrWidth-1:0] read_address,
    output logic [    Width-1:0] read_data
);

  logic                 write_enable_q;
  logic [AddrWidth-1:0] write_address_q;
  logic [    Width-1:0] write_data_q;
  logic                 read_enable_q;
  logic [AddrWidth-1:0] read_address_q;

  // MACRO INPUT REGISTERS
  // Every macro input is registered on the falling edge beside the group's tiles. The
  // half cycle covers the late macro clock at the hold check, and the access still takes
  // place at the rising edge it had without these registers. The enable and address flops
  // are kept, because synthesis would merge those of all groups of a memory into one
  // driving every tile.
  (* keep *)
  always_ff @(negedge clk) begin
    if (!rst_n) begin
      write_enable_q <= 1'b0;
      read_enable_q  <= 1'b0;
    end else begin
      write_enable_q <= write_enable;
      read_enable_q  <= read_enable;
    end
  end

  (* keep *)
  always_ff @(negedge clk) begin
    write_address_q <= write_address;
    read_address_q  <= read_address;
  end

  always_ff @(negedge clk) begin
    write_data_q <= write_data;
  end

  // MACROS
  sfec_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk  (clk),
      .we   (write_enable_q),
      .waddr(write_address_q),
      .wdata(write_data_q),
      .re   (read_enable_q),
      .raddr(read_address_q),
      .rdata(read_data)
  );

endmodule
