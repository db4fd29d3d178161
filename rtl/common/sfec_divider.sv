// Sequential restoring divider, one quotient bit a cycle.
module sfec_divider #(
    parameter int unsigned NumWidth = 32,
    parameter int unsigned DenWidth = 32
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    output logic                ready,
    input  logic [NumWidth-1:0] numerator,
    input  logic [DenWidth-1:0] denominator,
    output logic                done,
    output logic [NumWidth-1:0] quotient,
    output logic [DenWidth-1:0] remainder
);

  localparam int unsigned StepWidth = unsigned'($clog2(NumWidth + 1));
  localparam logic [StepWidth-1:0] Steps = StepWidth'(NumWidth);
  localparam logic [StepWidth-1:0] LastStep = 1;

  logic                 busy_q;
  logic                 done_q;
  logic [StepWidth-1:0] steps_left_q;
  logic [ NumWidth-1:0] quotient_q;  // numerator bits shift out as quotient bits shift in
  logic [ DenWidth-1:0] remainder_q;
  logic [ DenWidth-1:0] denominator_q;
  logic [   DenWidth:0] partial;
  logic [   DenWidth:0] difference;
  logic                 quotient_bit;

  assign ready = !busy_q;
  assign done = done_q;
  assign quotient = quotient_q;
  assign remainder = remainder_q;

  // STEP
  assign partial = {remainder_q, quotient_q[NumWidth-1]};
  assign difference = partial - {1'b0, denominator_q};
  assign quotient_bit = !difference[DenWidth];

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      steps_left_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (!busy_q && start) begin
        busy_q <= 1'b1;
        steps_left_q <= Steps;
      end else if (busy_q) begin
        steps_left_q <= steps_left_q - 1'b1;
        if (steps_left_q == LastStep) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk) begin
    if (!busy_q && start) begin
      quotient_q <= numerator;
      remainder_q <= '0;
      denominator_q <= denominator;
    end else if (busy_q) begin
      quotient_q  <= {quotient_q[NumWidth-2:0], quotient_bit};
      remainder_q <= quotient_bit ? difference[DenWidth-1:0] : partial[DenWidth-1:0];
    end
  end

endmodule
