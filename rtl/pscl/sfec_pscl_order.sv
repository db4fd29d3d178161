// Positions of a rate-1 node in increasing LLR magnitude, seven per path.
module sfec_pscl_order
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
#(
    parameter  int unsigned Lanes     = DefaultLanes,
    localparam int unsigned WordWidth = $clog2(Lanes)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic       [StageWidth-1:0] node_stage,
    input  tree_llr_t  [     Lanes-1:0] node_llr       [Paths],
    output logic       [ WordWidth-1:0] order_position [Paths][FlipSteps],
    output magnitude_t                  order_magnitude[Paths][FlipSteps],
    output logic       [   StepWidth:0] order_count
);

  // Each entry takes two cycles: eight partial minima, then the final one. A lane is
  // eligible when it comes after the previous entry in (magnitude, position) order.
  localparam int unsigned Groups = 8;
  localparam int unsigned LanesPerGroup = Lanes / Groups;

  typedef struct packed {
    logic                 valid;
    magnitude_t           magnitude;
    logic [WordWidth-1:0] position;
  } entry_t;

  function automatic entry_t entry_min(entry_t first, entry_t second);
    return (first.valid && (!second.valid || (first.magnitude <= second.magnitude))) ? first :
        second;
  endfunction

  logic                    running;
  logic                    second_half;
  logic   [StageWidth-1:0] stage;
  entry_t                  last        [Paths];
  entry_t                  partial     [Paths] [Groups];
  entry_t                  group_min   [Paths] [Groups];
  entry_t                  final_min   [Paths];

  // FIRST HALF
  always_comb begin
    for (int unsigned path = 0; path < Paths; path++) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        entry_t best;
        best = '0;
        for (int unsigned offset = 0; offset < LanesPerGroup; offset++) begin
          entry_t lane_entry;
          int unsigned lane;
          lane = group * LanesPerGroup + offset;
          lane_entry.magnitude = llr_magnitude(node_llr[path][lane]);
          lane_entry.position = WordWidth'(lane);
          lane_entry.valid = ((lane >> stage) == 0) && (!last[path].valid ||
              (lane_entry.magnitude > last[path].magnitude) ||
              ((lane_entry.magnitude == last[path].magnitude) &&
               (lane_entry.position > last[path].position)));
          best = entry_min(best, lane_entry);
        end
        group_min[path][group] = best;
      end
    end
  end

  // SECOND HALF
  always_comb begin
    for (int unsigned path = 0; path < Paths; path++) begin
      entry_t best;
      best = '0;
      for (int unsigned group = 0; group < Groups; group++) begin
        best = entry_min(best, partial[path][group]);
      end
      final_min[path] = best;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running     <= 1'b0;
      second_half <= 1'b0;
      order_count <= '0;
    end else if (start) begin
      running     <= 1'b1;
      second_half <= 1'b0;
      order_count <= '0;
    end else if (running) begin
      second_half <= !second_half;
      if (second_half) begin
        order_count <= order_count + 1'b1;
        if (order_count == (StepWidth + 1)'(FlipSteps - 1)) begin
          running <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      stage <= node_stage;
      for (int unsigned path = 0; path < Paths; path++) begin
        last[path].valid <= 1'b0;
      end
    end else if (running) begin
      if (!second_half) begin
        partial <= group_min;
      end else begin
        last <= final_min;
        for (int unsigned path = 0; path < Paths; path++) begin
          order_position[path][order_count[StepWidth-1:0]]  <= final_min[path].position;
          order_magnitude[path][order_count[StepWidth-1:0]] <= final_min[path].magnitude;
        end
      end
    end
  end

endmodule
