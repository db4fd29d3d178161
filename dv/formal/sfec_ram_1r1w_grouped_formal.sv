// Stand-in for sfec_ram_1r1w_grouped in proofs of one solver step a cycle, a plain RAM with its ports.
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

  sfec_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

endmodule
