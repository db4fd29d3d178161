// Polar mother-code size, rate-matching mode and bit kinds from one pass over the reliability sequence.
module sfec_polar_build
  import sfec_pkg::*;
  import sfec_tables_pkg::*;
  import sfec_polar_pkg::*;
#(
    parameter  int unsigned MaxLog2N = PolarMaxLog2N,
    parameter  int unsigned Lanes    = 8,
    localparam int unsigned MaxN     = 1 << MaxLog2N
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  logic        [  PolarPosWidth-1:0] k,
    input  polar_e_t                          e,
    input  logic                              parity_check,  // three PC bits
    output logic                              busy,
    output logic                              done,
    output logic        [PolarLog2NWidth-1:0] log2_n,
    output polar_mode_e                       mode,
    output polar_kind_e [           MaxN-1:0] kind
);

  localparam int unsigned Rows = PolarMaxN / Lanes;
  localparam int unsigned WalkRowWidth = $clog2(Rows);
  localparam int unsigned LaneWidth = $clog2(Lanes);
  localparam int unsigned RankWidth = PolarPosWidth + 1;
  localparam int unsigned ProductWidth = PolarEWidth + 5;

  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [ProductWidth-1:0] product_t;

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_SIZE,
    BUILD_MODE,
    BUILD_WALK,
    BUILD_DRAIN,
    BUILD_FIX,
    BUILD_DONE
  } state_e;

  function automatic logic [WalkRowWidth-1:0] top_row(logic [PolarLog2NWidth-1:0] size_log2);
    logic [WalkRowWidth-1:0] row;
    row = '0;
    for (int unsigned n = PolarMinLog2N; n <= MaxLog2N; n++) begin
      if (size_log2 == PolarLog2NWidth'(n)) begin
        row = WalkRowWidth'(reliability_top(n) / Lanes);
      end
    end
    return row;
  endfunction

  function automatic logic [PolarLog2NWidth-1:0] ceil_log2(product_t value);
    logic [PolarLog2NWidth-1:0] result;
    product_t below;
    below  = value - 1'b1;
    result = '0;
    for (int unsigned index = 0; index < ProductWidth; index++) begin
      if (below[index]) begin
        result = PolarLog2NWidth'(index + 1);
      end
    end
    return result;
  endfunction

  state_e                             state_q;
  logic         [  PolarPosWidth-1:0] k_q;
  polar_e_t                           e_q;
  logic                               pc_q;
  logic         [PolarLog2NWidth-1:0] log2_n_q;
  polar_mode_e                        mode_q;
  logic         [PolarLog2NWidth-1:0] first_log2_q;
  logic         [PolarLog2NWidth-1:0] second_log2_q;
  logic                               weight_pc_q;
  polar_index_t                       puncture_low_q;
  polar_index_t                       puncture_count_q;

  // SIZE
  // n1 and n2 of TS 38.212 section 5.3.1, n_min = 5
  logic         [PolarLog2NWidth-1:0] e_log2;
  product_t                           e_times8;
  product_t                           e_times9;
  product_t                           e_bound;
  product_t                           k_times16;
  logic         [PolarLog2NWidth-1:0] first_log2;
  logic         [PolarLog2NWidth-1:0] chosen_log2;

  assign e_log2 = ceil_log2(product_t'(e_q));
  assign e_times8 = product_t'(e_q) << 3;
  assign e_times9 = e_times8 + product_t'(e_q);
  assign e_bound = (e_log2 == '0) ? product_t'(4) : (product_t'(9) << (e_log2 - 1'b1));
  assign k_times16 = product_t'(k_q) << 4;
  assign first_log2 = ((e_times8 <= e_bound) && (k_times16 < e_times9) && (e_log2 != '0)) ?
      e_log2 - 1'b1 : e_log2;

  always_comb begin
    chosen_log2 = first_log2_q;
    if (second_log2_q < chosen_log2) chosen_log2 = second_log2_q;
    if (PolarLog2NWidth'(MaxLog2N) < chosen_log2) chosen_log2 = PolarLog2NWidth'(MaxLog2N);
    if (chosen_log2 < PolarLog2NWidth'(PolarMinLog2N))
      chosen_log2 = PolarLog2NWidth'(PolarMinLog2N);
  end

  // MODE AND PRE-FROZEN LIMITS
  product_t size_wide;
  product_t mode_limit;

  assign size_wide  = product_t'(1) << chosen_log2;
  assign mode_limit = (product_t'(e_q) << 2) + (product_t'(e_q) << 1) + product_t'(e_q);

  // Puncturing also freezes the lowest ceil(3N/4 - E/2) or ceil(9N/16 - E/4) bit indices
  polar_index_t puncture_low;
  product_t     three_quarter;
  product_t     nine_sixteenth;

  assign three_quarter  = (size_wide << 1) + size_wide - (product_t'(e_q) << 1) + product_t'(3);
  assign nine_sixteenth = (size_wide << 3) + size_wide - (product_t'(e_q) << 2) + product_t'(15);

  always_comb begin
    if ((product_t'(e_q) << 2) >= (size_wide << 1) + size_wide) begin
      puncture_low = PolarIndexWidth'(three_quarter >> 2);
    end else begin
      puncture_low = PolarIndexWidth'(nine_sixteenth >> 4);
    end
  end

  // WALK
  logic [WalkRowWidth-1:0] row_q;
  logic row_valid_q;
  logic entry_valid_q;
  polar_index_t entry_q[Lanes];
  logic candidate_valid_q;
  logic [Lanes-1:0] candidate_q;
  polar_index_t candidate_index_q[Lanes];
  rank_t count_q;
  rank_t total;
  logic full;

  assign total = rank_t'(k_q) + (pc_q ? rank_t'(3) : '0);
  assign full  = (count_q >= total);

  // Stage 1: one ROM row, most reliable lane first
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      entry_q[lane] <= PolarReliability[{row_q, LaneWidth'(Lanes-1-lane)}];
    end
  end

  // Stage 2: entries inside N and not pre-frozen
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      polar_index_t position;
      logic frozen;
      position = subblock_backward(entry_q[lane], log2_n_q);
      frozen   = 1'b0;
      if (mode_q == POLAR_PUNCTURE) begin
        frozen = (position < puncture_count_q) || (entry_q[lane] < puncture_low_q);
      end else if (mode_q == POLAR_SHORTEN) begin
        frozen = (polar_e_t'(position) >= e_q);
      end
      candidate_q[lane] <= ((PolarIndexWidth + 1)'(entry_q[lane]) <
                            ((PolarIndexWidth + 1)'(1'b1) << log2_n_q)) && !frozen;
      candidate_index_q[lane] <= entry_q[lane];
    end
  end

  // Stage 3: rank and kind
  rank_t rank[Lanes];

  always_comb begin
    rank_t running;
    running = count_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      rank[lane] = running;
      running = running + rank_t'(candidate_q[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (state_q == BUILD_MODE) begin
      count_q <= '0;
    end else if (candidate_valid_q && !full) begin
      count_q <= rank[Lanes-1] + rank_t'(candidate_q[Lanes-1]);
    end
  end

  // The lightest-row search has its own stage after the ranks. BUILD_FIX reads its result two
  // or more cycles after the last row is ranked, so the extra stage costs no cycle.
  logic light_valid_q;
  logic [Lanes-1:0] light_q;
  logic [3:0] light_weight_q[Lanes];
  logic [MaxLog2N-1:0] light_index_q[Lanes];

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      light_q[lane] <= candidate_q[lane] && (rank[lane] < rank_t'(k_q));
      light_weight_q[lane] <= ones_count(candidate_index_q[lane]);
      light_index_q[lane] <= candidate_index_q[lane][MaxLog2N-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      light_valid_q <= 1'b0;
    end else begin
      light_valid_q <= candidate_valid_q;
    end
  end

  // Stage 4: lightest row among the K most reliable, the most reliable first on a tie
  localparam int unsigned LaneLevels = $clog2(Lanes);

  logic [3:0] best_weight_q;
  logic [MaxLog2N-1:0] best_index_q;
  logic best_valid_q;
  logic node_valid[LaneLevels+1][Lanes];
  logic [3:0] node_weight[LaneLevels+1][Lanes];
  logic [MaxLog2N-1:0] node_index[LaneLevels+1][Lanes];

  always_comb begin
    for (int unsigned node = 0; node < Lanes; node++) begin
      node_valid[0][node]  = light_q[node];
      node_weight[0][node] = light_weight_q[node];
      node_index[0][node]  = light_index_q[node];
    end
    for (int unsigned level = 1; level <= LaneLevels; level++) begin
      for (int unsigned node = 0; node < Lanes; node++) begin
        node_valid[level][node]  = 1'b0;
        node_weight[level][node] = '0;
        node_index[level][node]  = '0;
        if (node < (Lanes >> level)) begin
          if (node_valid[level-1][2*node+1] && (!node_valid[level-1][2*node] ||
              (node_weight[level-1][2*node+1] < node_weight[level-1][2*node]))) begin
            node_valid[level][node]  = 1'b1;
            node_weight[level][node] = node_weight[level-1][2*node+1];
            node_index[level][node]  = node_index[level-1][2*node+1];
          end else begin
            node_valid[level][node]  = node_valid[level-1][2*node];
            node_weight[level][node] = node_weight[level-1][2*node];
            node_index[level][node]  = node_index[level-1][2*node];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == BUILD_MODE) begin
      best_valid_q <= 1'b0;
    end else if (light_valid_q && node_valid[LaneLevels][0] &&
                 (!best_valid_q || (node_weight[LaneLevels][0] < best_weight_q))) begin
      best_valid_q  <= 1'b1;
      best_weight_q <= node_weight[LaneLevels][0];
      best_index_q  <= node_index[LaneLevels][0];
    end
  end

  // KIND MAP
  polar_kind_e [MaxN-1:0] kind_q;

  always_ff @(posedge clk) begin
    if (state_q == BUILD_MODE) begin
      for (int unsigned position = 0; position < MaxN; position++) begin
        kind_q[position] <= POLAR_FROZEN;
      end
    end else if (state_q == BUILD_FIX) begin
      if (weight_pc_q && best_valid_q) begin
        kind_q[best_index_q] <= POLAR_PC;
      end
    end else if (candidate_valid_q) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (candidate_q[lane] && (rank[lane] < total)) begin
          if (rank[lane] < rank_t'(k_q)) begin
            kind_q[candidate_index_q[lane][MaxLog2N-1:0]] <= POLAR_INFO;
          end else if ((rank[lane] == rank_t'(k_q)) && weight_pc_q) begin
            kind_q[candidate_index_q[lane][MaxLog2N-1:0]] <= POLAR_INFO;
          end else begin
            kind_q[candidate_index_q[lane][MaxLog2N-1:0]] <= POLAR_PC;
          end
        end
      end
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= BUILD_IDLE;
      row_valid_q <= 1'b0;
      entry_valid_q <= 1'b0;
      candidate_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= row_valid_q;
      candidate_valid_q <= entry_valid_q;
      case (state_q)
        BUILD_IDLE: begin
          if (start) state_q <= BUILD_SIZE;
        end
        BUILD_SIZE: state_q <= BUILD_MODE;
        BUILD_MODE: begin
          state_q <= BUILD_WALK;
          row_valid_q <= 1'b1;
        end
        BUILD_WALK: begin
          if ((row_q == '0) || full) begin
            state_q <= BUILD_DRAIN;
            row_valid_q <= 1'b0;
          end
        end
        BUILD_DRAIN: begin
          if (!entry_valid_q && !candidate_valid_q) state_q <= BUILD_FIX;
        end
        BUILD_FIX: state_q <= BUILD_DONE;
        BUILD_DONE: state_q <= BUILD_IDLE;
        default: state_q <= BUILD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == BUILD_MODE) begin
      row_q <= top_row(chosen_log2);
    end else if (row_valid_q && (row_q != '0)) begin
      row_q <= row_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start && (state_q == BUILD_IDLE)) begin
      k_q  <= k;
      e_q  <= e;
      pc_q <= parity_check;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == BUILD_SIZE) begin
      first_log2_q  <= first_log2;
      second_log2_q <= ceil_log2(product_t'(k_q)) + 3'd3;
      weight_pc_q   <= pc_q && (product_t'(e_q) + 3 > product_t'(k_q) + 192);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == BUILD_MODE) begin
      log2_n_q <= chosen_log2;
      if (product_t'(e_q) >= size_wide) begin
        mode_q <= POLAR_REPEAT;
      end else if (k_times16 <= mode_limit) begin
        mode_q <= POLAR_PUNCTURE;
      end else begin
        mode_q <= POLAR_SHORTEN;
      end
      puncture_low_q   <= puncture_low;
      puncture_count_q <= polar_index_t'(size_wide - product_t'(e_q));
    end
  end

  assign busy   = (state_q != BUILD_IDLE);
  assign done   = (state_q == BUILD_DONE);
  assign log2_n = log2_n_q;
  assign mode   = mode_q;
  assign kind   = kind_q;

endmodule
