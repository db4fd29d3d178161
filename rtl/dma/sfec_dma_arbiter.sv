// Round-robin arbiter with a one-hot grant.
module sfec_dma_arbiter #(
    parameter int unsigned Width = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] request,
    input  logic             advance,
    output logic [Width-1:0] grant
);

  logic [Width-1:0] after_last_q;
  logic [Width-1:0] masked;

  // Requests after the last winner come first, then the rest from the bottom
  assign masked = request & after_last_q;
  assign grant  = (masked != '0) ? masked & (~masked + 1'b1) : request & (~request + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last_q <= '0;
    end else if (advance && grant != '0) begin
      after_last_q <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
