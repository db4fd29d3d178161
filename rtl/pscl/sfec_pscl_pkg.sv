// Widths, types and lane functions of the list decoder.
package sfec_pscl_pkg;
  import sfec_pkg::*;

  // SIZES
  // The shipped build has 64 lanes per path and mother codes up to 1,024. Sizes that follow
  // from the lane count or the largest code are worked out in each module from its
  // parameters, except the path-memory tiling below, which the bound checker shares.
  localparam int unsigned DefaultLanes = 64;
  localparam int unsigned DefaultMaxLog2N = PolarMaxLog2N;
  localparam int unsigned Paths = PolarListSize;
  localparam int unsigned PathWidth = $clog2(Paths);
  localparam int unsigned Candidates = 2 * Paths;
  localparam int unsigned CandidateWidth = $clog2(Candidates);
  localparam int unsigned StageWidth = PolarLog2NWidth;
  localparam int unsigned PathCountWidth = $clog2(Paths + 1);
  localparam int unsigned ResultIndexWidth = $clog2(PolarResultBits);
  localparam int unsigned CostWidth = 12;
  localparam int unsigned MagnitudeWidth = PolarTreeLlrWidth - 1;
  localparam int unsigned FlipSteps = 7;
  localparam int unsigned StepWidth = 3;
  localparam int unsigned PcWidth = 5;
  localparam int unsigned CrcWidth = 11;

  typedef logic signed [PolarTreeLlrWidth-1:0] tree_llr_t;
  typedef logic [PathWidth-1:0] path_t;
  typedef logic [CostWidth-1:0] cost_t;
  typedef logic [PathMetricWidth-1:0] metric_t;
  typedef logic [MagnitudeWidth-1:0] magnitude_t;

  typedef enum logic [1:0] {
    PE_F    = 2'd0,
    PE_G    = 2'd1,
    PE_PASS = 2'd2
  } pe_mode_e;

  typedef enum logic [1:0] {
    UPDATE_INFO  = 2'd0,
    UPDATE_PC    = 2'd1,
    UPDATE_RATE0 = 2'd2,
    UPDATE_RATE1 = 2'd3
  } update_kind_e;

  // LANE FUNCTIONS
  function automatic magnitude_t llr_magnitude(tree_llr_t value);
    return value[PolarTreeLlrWidth-1] ? magnitude_t'(-value) : magnitude_t'(value);
  endfunction

  function automatic tree_llr_t llr_f(tree_llr_t a, tree_llr_t b);
    magnitude_t magnitude;
    magnitude = (llr_magnitude(a) < llr_magnitude(b)) ? llr_magnitude(a) : llr_magnitude(b);
    return (a[PolarTreeLlrWidth-1] ^ b[PolarTreeLlrWidth-1]) ? -tree_llr_t'({1'b0, magnitude})
                                                             : tree_llr_t'({1'b0, magnitude});
  endfunction

  function automatic tree_llr_t llr_g(tree_llr_t a, tree_llr_t b, logic beta);
    localparam logic signed [PolarTreeLlrWidth:0] SumMax = (PolarTreeLlrWidth + 1)'(PolarTreeLlrMax);
    logic signed [PolarTreeLlrWidth:0] wide_a;
    logic signed [PolarTreeLlrWidth:0] wide_b;
    logic signed [PolarTreeLlrWidth:0] sum;
    wide_a = (PolarTreeLlrWidth + 1)'(a);
    wide_b = (PolarTreeLlrWidth + 1)'(b);
    sum = beta ? (wide_b - wide_a) : (wide_b + wide_a);
    if (sum > SumMax) begin
      return tree_llr_t'(SumMax);
    end else if (sum < -SumMax) begin
      return tree_llr_t'(-SumMax);
    end
    return tree_llr_t'(sum);
  endfunction

  function automatic cost_t cost_add(cost_t a, cost_t b);
    logic [CostWidth:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[CostWidth] ? '1 : sum[CostWidth-1:0];
  endfunction

  // Involutory, so it maps partial sums back to bit decisions as well.
  function automatic logic [PolarResultBits-1:0] polar_transform(logic [PolarResultBits-1:0] bits);
    logic [PolarResultBits-1:0] value;
    value = bits;
    for (int unsigned half = 1; half < PolarResultBits; half = half * 2) begin
      for (int unsigned lane = 0; lane < PolarResultBits; lane++) begin
        if ((lane & half) == 0) begin
          value[lane] = value[lane] ^ value[lane+half];
        end
      end
    end
    return value;
  endfunction

  // PATH MEMORY TILING
  localparam int unsigned PathTileBits = 46;  // register-file tile the wrapper picks
  localparam int unsigned PathGroupTiles = 10;  // tiles per group of address copies

  function automatic int unsigned path_memory_tiles(int unsigned lanes);
    return (Paths * lanes * PolarTreeLlrWidth + PathTileBits - 1) / PathTileBits;
  endfunction

  function automatic int unsigned path_memory_groups(int unsigned lanes);
    return (path_memory_tiles(lanes) + PathGroupTiles - 1) / PathGroupTiles;
  endfunction

  // First path-memory word of a stage held in memory. The largest stage starts at word 0
  // and every smaller one follows it, so stage s starts 2^(s - first + 1) words from the end.
  function automatic int unsigned llr_ram_base(logic [StageWidth-1:0] stage,
                                               int unsigned first_stage, int unsigned words);
    int unsigned base;
    base = words - 2;
    for (int unsigned level = 0; level < (1 << StageWidth); level++) begin
      if ((level > first_stage) && ((2 << (level - first_stage)) <= words) &&
          (stage == StageWidth'(level))) begin
        base = words - (2 << (level - first_stage));
      end
    end
    return base;
  endfunction

  // Register y_k takes y_(k + amount) mod 5.
  function automatic logic [PcWidth-1:0] pc_rotate(logic [PcWidth-1:0] register,
                                                   int unsigned amount);
    logic [PcWidth-1:0] rotated;
    for (int unsigned index = 0; index < PcWidth; index++) begin
      rotated[index] = register[(index+amount)%PcWidth];
    end
    return rotated;
  endfunction

endpackage
