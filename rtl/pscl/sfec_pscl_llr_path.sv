// Source select, f and g lanes, small-node stages and rate-0 cost of one path.
module sfec_pscl_llr_path
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
#(
    parameter  int unsigned Lanes         = DefaultLanes,
    parameter  int unsigned MaxLog2N      = DefaultMaxLog2N,
    localparam int unsigned ReadWordWidth = MaxLog2N - unsigned'($clog2(Lanes)) - 1,
    localparam int unsigned TreeStages    = MaxLog2N,
    localparam int unsigned BetaBits      = 1 << (MaxLog2N - 1),
    localparam int unsigned FlopLlrs      = Lanes - 1
) (
    input  logic                                         clk,
    input  logic                                         flop_op,
    input  logic                                         data_channel,
    input  logic                                         hold_load,
    input  logic                                         compute_valid,
    input  logic                                         compute_split,
    input  logic      [   StageWidth-1:0]                compute_stage,
    input  pe_mode_e                                     compute_mode,
    input  logic      [ReadWordWidth-1:0]                compute_word,
    input  logic      [   StageWidth-1:0]                parent_stage,
    input  logic      [   TreeStages-1:0][PathWidth-1:0] llr_pointer,
    input  logic      [     BetaBits-1:0]                beta,
    input  tree_llr_t [        Lanes-1:0]                channel_word,
    input  tree_llr_t [        Lanes-1:0]                ram_data     [Paths],
    input  tree_llr_t [     FlopLlrs-1:0]                flop_values  [Paths],
    input  logic      [   StageWidth-1:0]                result_stage,
    input  logic                                         sum_valid,
    input  logic                                         cost_clear,
    output tree_llr_t [     FlopLlrs-1:0]                flop_value,
    output tree_llr_t [        Lanes-1:0]                node_llr,
    output cost_t                                        node_cost
);

  localparam int unsigned WordWidth = $clog2(Lanes);
  localparam int unsigned FlopStages = WordWidth;  // nodes of fewer than Lanes LLRs

  typedef tree_llr_t [Lanes-1:0] llr_word_t;
  typedef logic [Lanes*PolarTreeLlrWidth-1:0] llr_bits_t;

  // SOURCE SELECT
  // Stage s of the small nodes sits at LLR 2^s - 1 of a slot's flop word.
  llr_word_t flop_view[FlopStages][Paths];
  llr_word_t source;
  llr_word_t hold;

  for (genvar stage = 0; stage < FlopStages; stage++) begin : g_view
    always_comb begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        flop_view[stage][slot] = '0;
        flop_view[stage][slot][(1<<stage)-1:0] = flop_values[slot][(1<<stage)-1+:(1<<stage)];
      end
    end
  end

  always_comb begin
    path_t slot;
    slot = '0;
    for (int unsigned stage = 0; stage < TreeStages; stage++) begin
      if (parent_stage == StageWidth'(stage)) begin
        slot = llr_pointer[stage];
      end
    end
    if (flop_op) begin
      source = '0;
      for (int unsigned stage = 0; stage < FlopStages; stage++) begin
        if (parent_stage == StageWidth'(stage)) begin
          source = flop_view[stage][slot];
        end
      end
    end else if (data_channel) begin
      source = channel_word;
    end else begin
      source = ram_data[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold <= source;
    end
  end

  // LANES
  llr_word_t lane_out;

  always_comb begin
    llr_word_t first;
    llr_word_t second;
    logic [Lanes-1:0] left_beta;
    left_beta = beta[{compute_word, WordWidth'(0)}+:Lanes];
    if (compute_split) begin
      first  = hold;
      second = source;
    end else begin
      first  = source;
      second = source;
      for (int unsigned stage = 0; stage < FlopStages; stage++) begin
        if (compute_stage == StageWidth'(stage)) begin
          second = llr_word_t'(llr_bits_t'(source) >> (PolarTreeLlrWidth * (1 << stage)));
        end
      end
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      case (compute_mode)
        PE_F: lane_out[lane] = llr_f(first[lane], second[lane]);
        PE_G: lane_out[lane] = llr_g(first[lane], second[lane], left_beta[lane]);
        PE_PASS: lane_out[lane] = first[lane];
        default: lane_out[lane] = first[lane];
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (compute_valid) begin
      node_llr <= lane_out;
    end
  end

  // FLOP STAGES
  for (genvar stage = 0; stage < FlopStages; stage++) begin : g_stage
    tree_llr_t [(1<<stage)-1:0] value;

    always_ff @(posedge clk) begin
      if (compute_valid && (compute_stage == StageWidth'(unsigned'(stage)))) begin
        value <= lane_out[(1<<stage)-1:0];
      end
    end

    assign flop_value[(1<<stage)-1+:(1<<stage)] = value;
  end

  // RATE-0 COST
  // The adder tree is registered before accumulation. A clear drops sums still in flight
  // from the previous node. The sum keeps a bit above the cost with few lanes as well.
  localparam int unsigned SumWidth = (MagnitudeWidth + WordWidth > CostWidth) ?
      MagnitudeWidth + WordWidth : CostWidth + 1;
  localparam int unsigned TreeLevels = WordWidth;

  logic [SumWidth-1:0] word_sum;
  logic [SumWidth-1:0] tree     [TreeLevels+1][Lanes];

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      tree[0][lane] = '0;
      if (node_llr[lane][PolarTreeLlrWidth-1] && ((lane >> result_stage) == 0)) begin
        tree[0][lane] = SumWidth'(llr_magnitude(node_llr[lane]));
      end
    end
    for (int unsigned level = 1; level <= TreeLevels; level++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        tree[level][lane] = '0;
        if (lane < (Lanes >> level)) begin
          tree[level][lane] = tree[level-1][2*lane] + tree[level-1][2*lane+1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    word_sum <= tree[TreeLevels][0];
    if (cost_clear) begin
      node_cost <= '0;
    end else if (sum_valid) begin
      node_cost <= cost_add(node_cost,
                            (word_sum > SumWidth'({CostWidth{1'b1}})) ? '1 : CostWidth'(word_sum));
    end
  end

endmodule
