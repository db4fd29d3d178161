// Polar code construction helpers shared by the polar front end and the polar encoder.
package sfec_polar_pkg;
  import sfec_pkg::*;
  import sfec_tables_pkg::*;

  // WIDTHS
  localparam int unsigned PolarEWidth = 15;  // coded bits of one codeword
  localparam int unsigned PolarIndexWidth = 10;  // position within N = 1,024
  localparam int unsigned PolarMinLog2N = 5;
  localparam int unsigned SubblockLog2 = 5;

  typedef logic [PolarEWidth-1:0] polar_e_t;
  typedef logic [PolarIndexWidth-1:0] polar_index_t;

  typedef enum logic [1:0] {
    POLAR_REPEAT   = 2'd0,
    POLAR_PUNCTURE = 2'd1,
    POLAR_SHORTEN  = 2'd2
  } polar_mode_e;

  // SUB-BLOCK PATTERN INVERSE
  function automatic logic [SubblockLog2-1:0] subblock_inverse(logic [SubblockLog2-1:0] block);
    logic [SubblockLog2-1:0] found;
    found = '0;
    for (int unsigned index = 0; index < 32; index++) begin
      if (SubblockPattern[index] == block) begin
        found = SubblockLog2'(index);
      end
    end
    return found;
  endfunction

  // Codeword bit J(n) placed at circular-buffer position n (TS 38.212 section 5.4.1.1)
  function automatic polar_index_t subblock_forward(polar_index_t position,
                                                    logic [PolarLog2NWidth-1:0] log2_n);
    polar_index_t result;
    result = position;
    for (int unsigned n = PolarMinLog2N; n <= PolarMaxLog2N; n++) begin
      if (log2_n == PolarLog2NWidth'(n)) begin
        result = (polar_index_t'(SubblockPattern[position[n-1-:SubblockLog2]]) << (n - 5))
            | (position & polar_index_t'((1 << (n - 5)) - 1));
      end
    end
    return result;
  endfunction

  // Circular-buffer position of codeword bit q
  function automatic polar_index_t subblock_backward(polar_index_t bit_index,
                                                     logic [PolarLog2NWidth-1:0] log2_n);
    polar_index_t result;
    result = bit_index;
    for (int unsigned n = PolarMinLog2N; n <= PolarMaxLog2N; n++) begin
      if (log2_n == PolarLog2NWidth'(n)) begin
        result = (polar_index_t'(subblock_inverse(bit_index[n-1-:SubblockLog2])) << (n - 5)) |
            (bit_index & polar_index_t'((1 << (n - 5)) - 1));
      end
    end
    return result;
  endfunction

  // RELIABILITY WALK START
  // Highest sequence index whose entry lies below 2^n; the walk for mother code n starts there.
  // Only evaluated at elaboration, so Verilator drops the loop afterwards.
  /* verilator lint_off UNUSEDLOOP */
  function automatic int unsigned reliability_top(int unsigned log2_n);
    for (int unsigned index = PolarMaxN - 1; index > 0; index--) begin
      if (int'(PolarReliability[index]) < (1 << log2_n)) begin
        return index;
      end
    end
    return 0;
  endfunction
  /* verilator lint_on UNUSEDLOOP */

  function automatic logic [3:0] ones_count(polar_index_t value);
    logic [3:0] count;
    count = '0;
    for (int unsigned index = 0; index < PolarIndexWidth; index++) begin
      count = count + 4'(value[index]);
    end
    return count;
  endfunction

endpackage
