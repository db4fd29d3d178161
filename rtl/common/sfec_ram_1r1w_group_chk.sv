// Input timing of every sfec_ram_1r1w_group.
module sfec_ram_1r1w_group_chk #(
    parameter int unsigned Width     = 256,
    parameter int unsigned AddrWidth = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 write_enable,
    input logic [AddrWidth-1:0] write_address,
    input logic [    Width-1:0] write_data,
    input logic                 read_enable,
    input logic [AddrWidth-1:0] read_address,
    input logic                 write_enable_q,
    input logic [AddrWidth-1:0] write_address_q,
    input logic [    Width-1:0] write_data_q,
    input logic                 read_enable_q,
    input logic [AddrWidth-1:0] read_address_q
);

  // The falling-edge registers must hold at the rising edge what the tiles would have taken
  // without them. An input that changes in the second half of a cycle, such as one driven
  // by a testbench on the falling edge, would reach the tiles a cycle late.
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_enable_q == write_enable) &&
      (!write_enable || (write_address_q == write_address && write_data_q == write_data)))
  else $error("group write inputs changed after the falling edge");

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_enable_q == read_enable) && (!read_enable || (read_address_q == read_address)))
  else $error("group read inputs changed after the falling edge");

endmodule

bind sfec_ram_1r1w_group sfec_ram_1r1w_group_chk #(
    .Width    (Width),
    .AddrWidth(AddrWidth)
) u_group_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .write_enable   (write_enable),
    .write_address  (write_address),
    .write_data     (write_data),
    .read_enable    (read_enable),
    .read_address   (read_address),
    .write_enable_q (write_enable_q),
    .write_address_q(write_address_q),
    .write_data_q   (write_data_q),
    .read_enable_q  (read_enable_q),
    .read_address_q (read_address_q)
);
