// Simulation model of the ASAP7 fakeram7_64x25 one-port macro.
module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  localparam int unsigned Bits = 25;
  localparam int unsigned Words = 64;

  logic [Bits-1:0] memory[Words];

  // The output changes only on a read and holds through writes and idle cycles
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end
  end

endmodule
