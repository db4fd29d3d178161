// Cyclic shifter for every lifting size, rotating each packed segment within its Z lanes.
module sfec_ldcore_shifter
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Width = AppWidth
) (
    input  logic                              clk,
    input  logic  [     Lanes-1:0][Width-1:0] data_in,
    input  pack_e                             pack,
    input  logic  [ShiftWidth-1:0]            shift_near,  // s
    input  logic  [ShiftWidth-1:0]            shift_far,   // s + Lanes - Z
    input  logic  [ShiftWidth-1:0]            limit,       // Z - s
    output logic  [     Lanes-1:0][Width-1:0] data_out
);

  // Output lane l of a segment takes lane (l + s) mod Z of the same segment. Two full-width
  // rotations give lane l + s (no wrap) and lane l + s - Z (wrap), and a per-lane compare
  // against Z - s picks one. Lanes past Z in a segment carry no meaning.
  localparam int unsigned Stages = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned EarlyStages = Stages / 2;

  typedef logic [Lanes-1:0][Width-1:0] vector_t;

  function automatic vector_t rotate_stage(vector_t value, int unsigned stage);
    vector_t result;
    int unsigned step;
    step = (1 << stage) % Lanes;
    for (int unsigned position = 0; position < Lanes; position++) begin
      result[position] = value[(position+step)%Lanes];
    end
    return result;
  endfunction

  function automatic logic [ShiftWidth-1:0] local_lane(pack_e mode, int unsigned lane);
    case (mode)
      PACK_ONE:  return ShiftWidth'(lane);
      PACK_TWO:  return ShiftWidth'(lane % (Lanes / 2));
      PACK_FOUR: return ShiftWidth'(lane % (Lanes / 4));
      default:   return ShiftWidth'(lane);
    endcase
  endfunction

  // EARLY STAGES
  vector_t near_early;
  vector_t far_early;
  vector_t near_early_q;
  vector_t far_early_q;
  logic [ShiftWidth-1:0] shift_near_q;
  logic [ShiftWidth-1:0] shift_far_q;
  logic [ShiftWidth-1:0] limit_q;
  pack_e pack_q;

  always_comb begin
    near_early = data_in;
    far_early  = data_in;
    for (int unsigned stage = 0; stage < EarlyStages; stage++) begin
      if (shift_near[stage]) begin
        near_early = rotate_stage(near_early, stage);
      end
      if (shift_far[stage]) begin
        far_early = rotate_stage(far_early, stage);
      end
    end
  end

  always_ff @(posedge clk) begin
    near_early_q <= near_early;
    far_early_q  <= far_early;
    shift_near_q <= shift_near;
    shift_far_q  <= shift_far;
    limit_q      <= limit;
    pack_q       <= pack;
  end

  // LATE STAGES AND MERGE
  vector_t near_late;
  vector_t far_late;
  vector_t merged;

  always_comb begin
    near_late = near_early_q;
    far_late  = far_early_q;
    for (int unsigned stage = EarlyStages; stage < Stages; stage++) begin
      if (shift_near_q[stage]) begin
        near_late = rotate_stage(near_late, stage);
      end
      if (shift_far_q[stage]) begin
        far_late = rotate_stage(far_late, stage);
      end
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      merged[lane] = (local_lane(pack_q, lane) < limit_q) ? near_late[lane] : far_late[lane];
    end
  end

  always_ff @(posedge clk) begin
    data_out <= merged;
  end

endmodule
