// Input timing of every sfec_ram_1p_group.
module sfec_ram_1p_group_chk #(
    parameter int unsigned Width     = 256,
    parameter int unsigned AddrWidth = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 enable,
    input logic                 write_enable,
    input logic [AddrWidth-1:0] address,
    input logic [    Width-1:0] write_data,
    input logic                 enable_q,
    input logic                 write_enable_q,
    input logic [AddrWidth-1:0] address_q,
    input logic [    Width-1:0] write_data_q
);

  // The falling-edge registers must hold at the rising edge what the tiles would have
  // taken without them.
  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enable_q == enable) &&
      (!enable || (write_enable_q == write_enable && address_q == address)) &&
      (!(enable && write_enable) || write_data_q == write_data))
  else $error("group inputs changed after the falling edge");

endmodule

bind sfec_ram_1p_group sfec_ram_1p_group_chk #(
    .Width    (Width),
    .AddrWidth(AddrWidth)
) u_group_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .write_enable  (write_enable),
    .address       (address),
    .write_data    (write_data),
    .enable_q      (enable_q),
    .write_enable_q(write_enable_q),
    .address_q     (address_q),
    .write_data_q  (write_data_q)
);
