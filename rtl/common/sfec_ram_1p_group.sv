// Single-port memory with its inputs registered beside its tiles.
module sfec_ram_1p_group #(
    parameter  int unsigned Width     = 256,
    parameter  int unsigned Depth     = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 enable,
    input  logic                 write_enable,
    input  logic [AddrWidth-1:0] address,
    input  logic [    Width-1:0] write_data,
    output logic [    Width-1:0] read_data
);

  logic                 enable_q;
  logic                 write_enable_q;
  logic [AddrWidth-1:0] address_q;
  logic [    Width-1:0] write_data_q;

  // MACRO INPUT REGISTERS
  // As in sfec_ram_1r1w_group, every macro input is registered on the falling edge, so
  // the half cycle covers the late macro clock at the hold check and the access keeps
  // the rising edge it had without these registers.
  always_ff @(negedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable;
    end
  end

  always_ff @(negedge clk) begin
    write_enable_q <= write_enable;
    address_q      <= address;
    write_data_q   <= write_data;
  end

  // MACROS
  sfec_ram_1p #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk  (clk),
      .en   (enable_q),
      .we   (write_enable_q),
      .addr (address_q),
      .wdata(write_data_q),
      .rdata(read_data)
  );

endmodule
