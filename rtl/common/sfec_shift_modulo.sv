// Pipelined reduction of a circulant shift modulo Z by restoring subtraction.
module sfec_shift_modulo #(
    parameter int unsigned ShiftWidth    = 9,
    parameter int unsigned ZWidth        = 9,
    parameter int unsigned PayloadWidth  = 1,
    parameter int unsigned QuotientBits  = 8,
    parameter int unsigned StepsPerStage = 3,
    parameter int unsigned Stages        = (QuotientBits + StepsPerStage - 1) / StepsPerStage
) (
    input  logic                    clk,
    input  logic [      ZWidth-1:0] z,
    input  logic [  ShiftWidth-1:0] shift_in,
    input  logic [PayloadWidth-1:0] payload_in,
    output logic [  ShiftWidth-1:0] shift_out,
    output logic [PayloadWidth-1:0] payload_out
);

  localparam int unsigned WideWidth = ShiftWidth + QuotientBits;

  if (Stages * StepsPerStage < QuotientBits) begin : g_depth_check
    $error("sfec_shift_modulo: %0d stages cannot reduce %0d quotient bits", Stages, QuotientBits);
  end

  logic [  ShiftWidth-1:0] shift_q  [Stages+1];
  logic [PayloadWidth-1:0] payload_q[Stages+1];

  always_comb begin
    shift_q[0]   = shift_in;
    payload_q[0] = payload_in;
  end

  // Z times 128 down to Z, StepsPerStage steps a stage
  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    logic [ShiftWidth-1:0] reduced;

    always_comb begin
      reduced = shift_q[stage];
      for (int unsigned step = 0; step < StepsPerStage; step++) begin
        int unsigned power;
        logic [WideWidth-1:0] multiple;
        power = QuotientBits - 1 - (stage * StepsPerStage + step);
        if (stage * StepsPerStage + step < QuotientBits) begin
          multiple = WideWidth'(z) << power;
          if (WideWidth'(reduced) >= multiple) begin
            reduced = ShiftWidth'(WideWidth'(reduced) - multiple);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      shift_q[stage+1]   <= reduced;
      payload_q[stage+1] <= payload_q[stage];
    end
  end

  assign shift_out   = shift_q[Stages];
  assign payload_out = payload_q[Stages];

endmodule
