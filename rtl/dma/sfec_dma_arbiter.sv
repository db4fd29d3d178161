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
  logic [Width-1:0] ahead        [Width];

  // Requests after the last winner come first, then the rest from the bottom. The order
  // of every two requesters follows from the last winner alone, which keeps a late
  // request a few gates from the grant.
  always_comb begin
    for (int unsigned c = 0; c < Width; c++) begin
      for (int unsigned other = 0; other < Width; other++) begin
        ahead[c][other] = (after_last_q[other] && !after_last_q[c])
            || (after_last_q[other] == after_last_q[c] && other < c);
      end
      grant[c] = request[c] && ((request & ahead[c]) == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last_q <= '0;
    end else if (advance && grant != '0) begin
      after_last_q <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
