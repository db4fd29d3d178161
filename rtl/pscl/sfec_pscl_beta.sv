// Partial sums of the eight paths: the current node's sums and the left sums of every stage.
module sfec_pscl_beta
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
#(
    parameter  int unsigned Lanes      = DefaultLanes,
    parameter  int unsigned MaxLog2N   = DefaultMaxLog2N,
    localparam int unsigned WordWidth  = $clog2(Lanes),
    localparam int unsigned LeftStages = MaxLog2N - 1,
    localparam int unsigned BetaBits   = 1 << (MaxLog2N - 1)
) (
    input  logic                                      clk,
    input  logic                                      beta_zero,
    input  logic                                      bit_valid,
    input  logic      [     Paths-1:0]                bit_value,
    input  logic                                      rate1_end,
    input  logic                                      store_left,
    input  logic                                      combine,
    input  logic      [StageWidth-1:0]                stage,
    input  logic      [LeftStages-1:0][PathWidth-1:0] left_pointer  [Paths],
    input  path_t                                     path_origin   [Paths],
    input  logic      [ FlipSteps-1:0]                path_flips    [Paths],
    input  logic      [ WordWidth-1:0]                order_position[Paths][FlipSteps],
    input  tree_llr_t [     Lanes-1:0]                node_llr      [Paths],
    output logic      [  BetaBits-1:0]                beta          [Paths]
);

  localparam int unsigned BetaIndexWidth = $clog2(BetaBits);

  // LEFT SUMS
  // Stage s keeps 2^s bits per slot. The right child of stage s reads the left sums
  // through the path's pointer for that stage.
  logic [BetaBits/2-1:0] left_view[LeftStages][Paths];

  for (genvar level = 0; level < LeftStages; level++) begin : g_left
    logic [(1<<level)-1:0] value[Paths];

    always_ff @(posedge clk) begin
      if (store_left && (stage == StageWidth'(unsigned'(level)))) begin
        for (int unsigned slot = 0; slot < Paths; slot++) begin
          value[slot] <= beta[slot][(1<<level)-1:0];
        end
      end
    end

    always_comb begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        left_view[level][slot] = '0;
        left_view[level][slot][(1<<level)-1:0] = value[slot];
      end
    end
  end

  // NEXT SUMS
  logic [BetaBits-1:0] combined_view[LeftStages] [Paths];
  logic [BetaBits-1:0] combined     [     Paths];
  logic [BetaBits-1:0] rate1        [     Paths];

  for (genvar level = 0; level < LeftStages; level++) begin : g_combine
    always_comb begin
      for (int unsigned path = 0; path < Paths; path++) begin
        logic [(1<<level)-1:0] left;
        logic [(1<<level)-1:0] right;
        left = left_view[level][left_pointer[path][level]][(1<<level)-1:0];
        right = beta[path][(1<<level)-1:0];
        combined_view[level][path] = '0;
        combined_view[level][path][(2<<level)-1:0] = {right, left ^ right};
      end
    end
  end

  always_comb begin
    for (int unsigned path = 0; path < Paths; path++) begin
      combined[path] = '0;
      for (int unsigned level = 0; level < LeftStages; level++) begin
        if (stage == StageWidth'(level)) begin
          combined[path] = combined_view[level][path];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned path = 0; path < Paths; path++) begin
      path_t origin;
      origin = path_origin[path];
      rate1[path] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if ((lane >> stage) == 0) begin
          rate1[path][lane] = node_llr[origin][lane] < 0;
        end
      end
      for (int unsigned step = 0; step < FlipSteps; step++) begin
        if (path_flips[path][step]) begin
          rate1[path][BetaIndexWidth'(order_position[origin][step])] =
              !rate1[path][BetaIndexWidth'(order_position[origin][step])];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned path = 0; path < Paths; path++) begin
      if (beta_zero) begin
        beta[path] <= '0;
      end else if (bit_valid) begin
        beta[path] <= BetaBits'(bit_value[path]);
      end else if (rate1_end) begin
        beta[path] <= rate1[path];
      end else if (combine) begin
        beta[path] <= combined[path];
      end
    end
  end

endmodule
