// Parallel CRC steps for the TS 38.212 section 5.1 polynomials.
package sfec_crc_pkg;

  // data[63] is the first bit of the sequence, and state bit width-1 is the first CRC bit.

  // POLYNOMIALS
  // Generator coefficients below x^width, highest power at the left.
  localparam int unsigned CrcMaxWidth = 24;
  typedef logic [CrcMaxWidth-1:0] crc_state_t;

  localparam crc_state_t Crc24aPoly = 24'h864CFB;
  localparam crc_state_t Crc24bPoly = 24'h800063;
  localparam crc_state_t Crc24cPoly = 24'hB2B117;
  localparam crc_state_t Crc16Poly = 24'h001021;
  localparam crc_state_t Crc11Poly = 24'h000621;
  localparam crc_state_t Crc6Poly = 24'h000021;

  // GENERIC STEP
  // Takes the first bits (1 to 64) of data. A constant bit count gives one XOR tree. A bit
  // count from a signal gives a chain as deep as its largest value, so keep it off critical
  // paths.
  function automatic crc_state_t crc_next(crc_state_t state, logic [63:0] data, int unsigned bits,
                                          crc_state_t poly, int unsigned width);
    crc_state_t next;
    crc_state_t mask;
    logic feedback;
    mask = (crc_state_t'(1) << width) - crc_state_t'(1);
    next = state & mask;
    for (int unsigned index = 0; index < 64; index++) begin
      if (index < bits) begin
        feedback = next[width-1] ^ data[63-index];
        next = (next << 1) & mask;
        if (feedback) begin
          next = next ^ poly;
        end
      end
    end
    return next;
  endfunction

  // PER-POLYNOMIAL STEPS
  function automatic logic [23:0] crc24a_next(logic [23:0] state, logic [63:0] data,
                                              int unsigned bits);
    return crc_next(state, data, bits, Crc24aPoly, 24);
  endfunction

  function automatic logic [23:0] crc24b_next(logic [23:0] state, logic [63:0] data,
                                              int unsigned bits);
    return crc_next(state, data, bits, Crc24bPoly, 24);
  endfunction

  function automatic logic [23:0] crc24c_next(logic [23:0] state, logic [63:0] data,
                                              int unsigned bits);
    return crc_next(state, data, bits, Crc24cPoly, 24);
  endfunction

  function automatic logic [15:0] crc16_next(logic [15:0] state, logic [63:0] data,
                                             int unsigned bits);
    return 16'(crc_next(crc_state_t'(state), data, bits, Crc16Poly, 16));
  endfunction

  function automatic logic [10:0] crc11_next(logic [10:0] state, logic [63:0] data,
                                             int unsigned bits);
    return 11'(crc_next(crc_state_t'(state), data, bits, Crc11Poly, 11));
  endfunction

  function automatic logic [5:0] crc6_next(logic [5:0] state, logic [63:0] data, int unsigned bits);
    return 6'(crc_next(crc_state_t'(state), data, bits, Crc6Poly, 6));
  endfunction

endpackage
