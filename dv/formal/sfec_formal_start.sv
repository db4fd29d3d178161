// Reset in the first cycle, and chosen values that change only in reset.
module sfec_formal_start #(
    parameter int unsigned ChoiceWidth = 64
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [ChoiceWidth-1:0] choice,
    output logic                   start
);

  logic                   start_q = 1'b1;
  logic [ChoiceWidth-1:0] choice_q;

  always_ff @(posedge clk) begin
    start_q  <= 1'b0;
    choice_q <= choice;
  end

  always_comb begin
    if (start_q) assume (!rst_n);
    if (!start_q && rst_n) assume (choice == choice_q);
  end

  assign start = start_q;

endmodule
