// Sequential restoring divider giving StepBits quotient bits a cycle.
module sfec_divider #(
    parameter int unsigned NumWidth = 32,
    parameter int unsigned DenWidth = 32,
    parameter int unsigned StepBits = 1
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

  // The numerator is widened with leading zeros to a whole number of cycles, which leaves the
  // quotient and remainder unchanged.
  localparam int unsigned Cycles = (NumWidth + StepBits - 1) / StepBits;
  localparam int unsigned WorkWidth = Cycles * StepBits;
  localparam int unsigned CountWidth = unsigned'($clog2(Cycles + 1));
  localparam logic [CountWidth-1:0] CycleCount = CountWidth'(Cycles);
  localparam logic [CountWidth-1:0] LastCycle = 1;

  logic busy_q;
  logic done_q;
  logic [CountWidth-1:0] cycles_left_q;
  logic [WorkWidth-1:0] quotient_q;  // numerator bits shift out as quotient bits shift in
  logic [DenWidth-1:0] remainder_q;
  logic [DenWidth-1:0] denominator_q;
  logic [DenWidth-1:0] remainder_chain[StepBits+1];
  logic [StepBits-1:0] quotient_bits;

  assign ready = !busy_q;
  assign done = done_q;
  assign quotient = quotient_q[NumWidth-1:0];
  assign remainder = remainder_q;

  // RESTORING STEPS
  assign remainder_chain[0] = remainder_q;

  for (genvar step = 0; step < StepBits; step++) begin : g_step
    logic [DenWidth:0] partial;
    logic [DenWidth:0] difference;

    assign partial = {remainder_chain[step], quotient_q[WorkWidth-1-step]};
    assign difference = partial - {1'b0, denominator_q};
    assign quotient_bits[StepBits-1-step] = !difference[DenWidth];
    assign remainder_chain[step+1] = difference[DenWidth] ? partial[DenWidth-1:0] :
        difference[DenWidth-1:0];
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      cycles_left_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (!busy_q && start) begin
        busy_q <= 1'b1;
        cycles_left_q <= CycleCount;
      end else if (busy_q) begin
        cycles_left_q <= cycles_left_q - 1'b1;
        if (cycles_left_q == LastCycle) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk) begin
    if (!busy_q && start) begin
      quotient_q <= '0;
      quotient_q[NumWidth-1:0] <= numerator;
      remainder_q <= '0;
      denominator_q <= denominator;
    end else if (busy_q) begin
      quotient_q  <= WorkWidth'({quotient_q, quotient_bits});
      remainder_q <= remainder_chain[StepBits];
    end
  end

endmodule
