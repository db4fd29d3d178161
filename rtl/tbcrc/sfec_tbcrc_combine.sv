// Moves partial TB CRCs to the end of the TB by multiplying with x^n modulo CRC24A.
module sfec_tbcrc_combine
  import sfec_pkg::*;
  import sfec_tbcrc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  block_result_t                     in_result,
    input  logic          [ExponentWidth-1:0] in_exponent,
    output logic                              out_valid,
    output block_result_t                     out_result
);

  // Only a segmented TB has a nonzero exponent, and a segmented TB always carries CRC24A.
  localparam logic [TbCrcWidth-1:0] Poly = sfec_crc_pkg::Crc24aPoly;
  localparam int unsigned Steps = ExponentWidth;

  typedef logic [TbCrcWidth-1:0] residue_t;
  typedef residue_t [TbCrcWidth-1:0] matrix_t;  // column i is x^i times the multiplier
  typedef matrix_t [Steps-1:0] matrix_list_t;

  // Remainder of a * b modulo the polynomial, bit i holding the coefficient of x^i
  function automatic residue_t multiply_mod(residue_t a, residue_t b);
    residue_t product;
    product = '0;
    for (int index = TbCrcWidth - 1; index >= 0; index--) begin
      product = product[TbCrcWidth-1] ? ((product << 1) ^ Poly) : (product << 1);
      if (a[index]) begin
        product = product ^ b;
      end
    end
    return product;
  endfunction

  function automatic matrix_list_t doubling_matrices();
    matrix_list_t matrices;
    matrix_t matrix;
    residue_t power;
    power = residue_t'(2);
    for (int unsigned step = 0; step < Steps; step++) begin
      for (int unsigned column = 0; column < TbCrcWidth; column++) begin
        matrix[column] = multiply_mod(residue_t'(1) << column, power);
      end
      matrices[step] = matrix;
      power = multiply_mod(power, power);
    end
    return matrices;
  endfunction

  // Step i multiplies by the constant x^(2^i), a fixed XOR network
  localparam matrix_list_t Power = doubling_matrices();

  function automatic residue_t apply(residue_t value, matrix_t matrix);
    residue_t product;
    product = '0;
    for (int unsigned column = 0; column < TbCrcWidth; column++) begin
      product = product ^ (value[column] ? matrix[column] : '0);
    end
    return product;
  endfunction

  // SQUARE-AND-MULTIPLY PIPELINE
  logic          [  Steps:0]                    valid_q;
  block_result_t [  Steps:0]                    result_q;
  logic          [Steps-1:0][ExponentWidth-1:0] exponent_q;

  assign valid_q[0]    = in_valid;
  assign result_q[0]   = in_result;
  assign exponent_q[0] = in_exponent;

  for (genvar step = 0; step < Steps; step++) begin : g_step
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[step+1] <= 1'b0;
      end else begin
        valid_q[step+1] <= valid_q[step];
      end
    end

    always_ff @(posedge clk) begin
      result_q[step+1] <= result_q[step];
      if (exponent_q[step][step]) begin
        result_q[step+1].remainder <= apply(result_q[step].remainder, Power[step]);
      end
    end

    if (step < Steps - 1) begin : g_exponent
      always_ff @(posedge clk) begin
        exponent_q[step+1] <= exponent_q[step];
      end
    end
  end

  assign out_valid  = valid_q[Steps];
  assign out_result = result_q[Steps];

endmodule
