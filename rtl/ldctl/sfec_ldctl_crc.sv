// Column-wide CRC check of a block's hard decisions during the read-out.
module sfec_ldctl_crc
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
  import sfec_crc_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // BLOCK
    input  logic                           setup,
    input  logic     [         ZWidth-1:0] z,
    input  crc_sel_e                       crc_sel,
    input  logic     [         KWidth-1:0] k_prime,
    input  pack_e                          pack,
    // READ-OUT
    input  logic     [   SegmentWidth-1:0] segment,
    input  logic                           readout_start,
    input  logic                           hd_valid,
    input  logic     [          Lanes-1:0] hd,
    // OUTPUT BUFFER WRITE
    output logic                           column_valid,
    output logic     [InfoColumnWidth-1:0] column_index,
    output logic     [          Lanes-1:0] column_bits,    // lane 0 first, bits past K' cleared
    // VERDICT
    output logic                           done,
    output logic                           pass
);

  // Column c adds its bits with lane 0 as the highest power, which multiplies the message
  // by x^(Lanes - Z). The generators are prime to x, so the remainder is zero exactly when
  // the plain CRC remainder is, and trailing zeros past K' do not change the verdict.
  localparam int unsigned NumPolys = 3;

  typedef logic [CrcMaxWidth-1:0][Lanes-1:0] lane_masks_t;

  function automatic crc_state_t times_x(crc_state_t value, crc_state_t poly, int unsigned width);
    crc_state_t mask;
    crc_state_t result;
    mask   = (crc_state_t'(1) << width) - crc_state_t'(1);
    result = (value << 1) & mask;
    if (value[width-1]) begin
      result = result ^ poly;
    end
    return result;
  endfunction

  function automatic crc_state_t multiply(crc_state_t left, crc_state_t right, crc_state_t poly,
                                          int unsigned width);
    crc_state_t result;
    result = '0;
    for (int index = CrcMaxWidth - 1; index >= 0; index--) begin
      if (index < int'(width)) begin
        result = times_x(result, poly, width);
        if (right[index]) begin
          result = result ^ left;
        end
      end
    end
    return result;
  endfunction

  function automatic lane_masks_t lane_masks(crc_state_t poly, int unsigned width);
    lane_masks_t masks;
    crc_state_t  lane_power;
    lane_power = crc_state_t'(1);
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      for (int unsigned bit_index = 0; bit_index < CrcMaxWidth; bit_index++) begin
        masks[bit_index][lane] = lane_power[bit_index];
      end
      lane_power = times_x(lane_power, poly, width);
    end
    return masks;
  endfunction

  function automatic crc_state_t poly_of(int unsigned select);
    case (select)
      0: return Crc24bPoly;
      1: return Crc24aPoly;
      default: return Crc16Poly;
    endcase
  endfunction

  function automatic int unsigned width_of(int unsigned select);
    return (select == 2) ? 16 : 24;
  endfunction

  // MASKING
  logic [KWidth-1:0] remaining;
  logic [InfoColumnWidth-1:0] next_column;
  logic [ZWidth-1:0] limit;
  logic last_column;
  logic [Lanes-1:0] masked;

  assign last_column = (remaining <= KWidth'(z));
  assign limit = last_column ? ZWidth'(remaining) : z;

  // The block's segment is moved to lane 0 before masking. Each lane picks among fixed
  // lanes, so that no lane carries a full-width variable shift.
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic source;
      case (pack)
        PACK_ONE: source = hd[lane];
        PACK_TWO: begin
          if (lane >= Lanes / 2) begin
            source = 1'b0;
          end else if (segment[0]) begin
            source = hd[(lane+Lanes/2)%Lanes];
          end else begin
            source = hd[lane];
          end
        end
        PACK_FOUR: begin
          if (lane >= Lanes / 4) begin
            source = 1'b0;
          end else begin
            source = hd[lane];
            for (int unsigned quarter = 1; quarter < MaxSegments; quarter++) begin
              if (segment == SegmentWidth'(quarter)) begin
                source = hd[(lane+quarter*(Lanes/4))%Lanes];
              end
            end
          end
        end
        default:  source = hd[lane];
      endcase
      masked[lane] = source && (ZWidth'(lane) < limit);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining   <= '0;
      next_column <= '0;
    end else if (readout_start) begin
      remaining   <= k_prime;
      next_column <= '0;
    end else if (hd_valid) begin
      remaining   <= last_column ? '0 : remaining - KWidth'(z);
      next_column <= next_column + 1'b1;
    end
  end

  logic column_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_valid <= 1'b0;
    end else begin
      column_valid <= hd_valid;
    end
  end

  always_ff @(posedge clk) begin
    column_index <= next_column;
    column_bits  <= masked;
    column_last  <= last_column;
  end

  // POWER OF X BY Z
  // Square and multiply over the bits of Z, most significant first, one bit a cycle.
  logic [$clog2(ZWidth+1)-1:0] power_step;
  logic power_busy;
  crc_state_t [NumPolys-1:0] power;
  crc_state_t [NumPolys-1:0] power_next;
  logic [ZWidth-1:0] exponent;

  always_comb begin
    for (int unsigned select = 0; select < NumPolys; select++) begin
      power_next[select] =
          multiply(power[select], power[select], poly_of(select), width_of(select));
      if (exponent[ZWidth-1]) begin
        power_next[select] = times_x(power_next[select], poly_of(select), width_of(select));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_busy <= 1'b0;
      power_step <= '0;
      exponent   <= '0;
      power      <= '0;
    end else if (setup) begin
      power_busy <= 1'b1;
      power_step <= '0;
      exponent   <= z;
      for (int unsigned select = 0; select < NumPolys; select++) begin
        power[select] <= crc_state_t'(1);
      end
    end else if (power_busy) begin
      power      <= power_next;
      exponent   <= exponent << 1;
      power_step <= power_step + 1'b1;
      if (power_step == ($clog2(ZWidth + 1))'(ZWidth - 1)) begin
        power_busy <= 1'b0;
      end
    end
  end

  // COLUMN REMAINDERS
  crc_state_t [NumPolys-1:0] column_remainder;
  logic remainder_valid;
  logic remainder_last;

  for (genvar select = 0; select < NumPolys; select++) begin : g_poly
    localparam lane_masks_t Masks = lane_masks(poly_of(select), width_of(select));

    always_ff @(posedge clk) begin
      for (int unsigned bit_index = 0; bit_index < CrcMaxWidth; bit_index++) begin
        column_remainder[select][bit_index] <= ^(column_bits & Masks[bit_index]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remainder_valid <= 1'b0;
    end else begin
      remainder_valid <= column_valid;
    end
  end

  always_ff @(posedge clk) begin
    remainder_last <= column_last;
  end

  // ACCUMULATION
  crc_state_t [NumPolys-1:0] state;
  crc_state_t [NumPolys-1:0] state_next;

  always_comb begin
    for (int unsigned select = 0; select < NumPolys; select++) begin
      state_next[select] = multiply(state[select], power[select], poly_of(select),
                                    width_of(select)) ^ column_remainder[select];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '0;
      done  <= 1'b0;
      pass  <= 1'b0;
    end else begin
      done <= 1'b0;
      if (readout_start) begin
        state <= '0;
      end else if (remainder_valid) begin
        state <= state_next;
        if (remainder_last) begin
          done <= 1'b1;
          case (crc_sel)
            CRC_SEL_CB24B: pass <= (state_next[0] == '0);
            CRC_SEL_TB24A: pass <= (state_next[1] == '0);
            CRC_SEL_TB16: pass <= (state_next[2] == '0);
            default: pass <= (state_next[0] == '0);
          endcase
        end
      end
    end
  end

endmodule
