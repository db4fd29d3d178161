// Per-path state of the list decoder: metrics, memory pointers, PC registers and decided bits.
module sfec_pscl_paths
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
#(
    parameter  int unsigned Lanes           = DefaultLanes,
    parameter  int unsigned MaxLog2N        = DefaultMaxLog2N,
    localparam int unsigned TreeStages      = MaxLog2N,
    localparam int unsigned LeftStages      = MaxLog2N - 1,
    localparam int unsigned BetaBits        = 1 << (MaxLog2N - 1),
    localparam int unsigned StreamWordWidth = MaxLog2N - ResultIndexWidth,
    localparam int unsigned StreamWords     = 1 << StreamWordWidth
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              begin_decode,
    input  logic                                              update,
    input  update_kind_e                                      update_kind,
    input  logic         [                1:0]                update_rotation,
    input  logic         [      StepWidth-1:0]                update_step,
    output logic                                              update_busy,
    output logic                                              update_commit,
    input  tree_llr_t    [          Lanes-1:0]                node_llr       [Paths],
    input  cost_t                                             node_cost      [Paths],
    input  magnitude_t                                        order_magnitude[Paths][FlipSteps],
    input  logic                                              rate1_start,
    input  logic                                              llr_own,
    input  logic         [     StageWidth-1:0]                llr_own_stage,
    input  logic                                              left_own,
    input  logic         [     StageWidth-1:0]                left_own_stage,
    input  logic                                              append,
    input  logic         [     StageWidth-1:0]                append_stage,
    input  logic         [       BetaBits-1:0]                beta           [Paths],
    input  logic                                              flush,
    output logic                                              bit_valid,
    output logic         [          Paths-1:0]                bit_value,
    output logic         [ PathCountWidth-1:0]                path_count,
    output metric_t                                           path_metric    [Paths],
    output logic         [     TreeStages-1:0][PathWidth-1:0] llr_pointer    [Paths],
    output logic         [     LeftStages-1:0][PathWidth-1:0] left_pointer   [Paths],
    output logic         [    StreamWords-1:0][PathWidth-1:0] stream_pointer [Paths],
    output path_t                                             path_origin    [Paths],
    output logic         [      FlipSteps-1:0]                path_flips     [Paths],
    output logic         [  PolarPosWidth-1:0]                info_count,
    output logic                                              stream_write,
    output logic         [StreamWordWidth-1:0]                stream_address,
    output logic         [PolarResultBits-1:0]                stream_data    [Paths]
);

  // PATH STATE
  logic         [        PcWidth-1:0] pc           [     Paths];
  logic         [PolarResultBits-1:0] partial      [     Paths];

  // CANDIDATES
  logic                               flight_rank;
  update_kind_e                       pending_kind;
  logic         [      StepWidth-1:0] pending_step;
  cost_t                              issue_metric [Candidates];
  logic         [     Candidates-1:0] issue_valid;
  logic                               issue_fork;

  always_comb begin
    issue_fork = (update_kind == UPDATE_INFO) || (update_kind == UPDATE_RATE1);
    for (int unsigned path = 0; path < Paths; path++) begin
      logic       negative;
      logic       pc_bit;
      magnitude_t magnitude;
      cost_t      metric;
      logic       live;
      negative = node_llr[path][0] < 0;
      magnitude = llr_magnitude(node_llr[path][0]);
      pc_bit = pc[path][1];
      metric = cost_t'(path_metric[path]);
      live = path < path_count;
      issue_valid[2*path] = live;
      issue_valid[2*path+1] = live && issue_fork;
      case (update_kind)
        UPDATE_INFO: begin
          issue_metric[2*path]   = negative ? cost_add(metric, cost_t'(magnitude)) : metric;
          issue_metric[2*path+1] = negative ? metric : cost_add(metric, cost_t'(magnitude));
        end
        UPDATE_PC: begin
          issue_metric[2*path] = (pc_bit != negative) ? cost_add(metric, cost_t'(magnitude)) :
              metric;
          issue_metric[2*path+1] = metric;
        end
        UPDATE_RATE0: begin
          issue_metric[2*path]   = cost_add(metric, node_cost[path]);
          issue_metric[2*path+1] = metric;
        end
        UPDATE_RATE1: begin
          issue_metric[2*path] = metric;
          issue_metric[2*path+1] =
              cost_add(metric, cost_t'(order_magnitude[path_origin[path]][update_step]));
        end
        default: begin
          issue_metric[2*path]   = metric;
          issue_metric[2*path+1] = metric;
        end
      endcase
    end
  end

  // SORTER
  logic                         sort_commit;
  logic                         sort_fork;
  logic    [         Paths-1:0] survivor_valid;
  logic    [CandidateWidth-1:0] survivor_source[Paths];
  metric_t                      survivor_metric[Paths];

  sfec_pscl_sort u_sort (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue          (update),
      .issue_fork     (issue_fork),
      .issue_metric   (issue_metric),
      .issue_valid    (issue_valid),
      .commit         (sort_commit),
      .commit_fork    (sort_fork),
      .survivor_valid (survivor_valid),
      .survivor_source(survivor_source),
      .survivor_metric(survivor_metric)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_rank <= 1'b0;
    end else begin
      flight_rank <= update;
    end
  end

  always_ff @(posedge clk) begin
    if (update) begin
      pending_kind <= update_kind;
      pending_step <= update_step;
    end
  end

  assign update_busy   = flight_rank || sort_commit;
  assign update_commit = sort_commit;

  // DECIDED BITS
  // A PC leaf decides at issue, an information leaf at commit.
  always_comb begin
    bit_valid = 1'b0;
    bit_value = '0;
    if (update && (update_kind == UPDATE_PC)) begin
      bit_valid = 1'b1;
      for (int unsigned path = 0; path < Paths; path++) begin
        bit_value[path] = pc[path][1];
      end
    end else if (sort_commit && (pending_kind == UPDATE_INFO)) begin
      bit_valid = 1'b1;
      for (int unsigned path = 0; path < Paths; path++) begin
        bit_value[path] = survivor_source[path][0];
      end
    end
  end

  // APPEND
  // New bits go at the common fill offset. A completed word is written for every slot at
  // once and its pointer becomes the path's own.
  logic [2*PolarResultBits-1:0] shifted    [Paths];
  logic [    PolarPosWidth-1:0] next_count;
  logic                         word_done;

  always_comb begin
    next_count = info_count + (PolarPosWidth'(1'b1) << append_stage);
    word_done = append && (next_count[PolarPosWidth-1:ResultIndexWidth] !=
                           info_count[PolarPosWidth-1:ResultIndexWidth]);
    for (int unsigned path = 0; path < Paths; path++) begin
      logic [PolarResultBits-1:0] bits;
      bits = polar_transform(beta[path][PolarResultBits-1:0]);
      for (int unsigned lane = 0; lane < PolarResultBits; lane++) begin
        if (!append || ((lane >> append_stage) != 0)) begin
          bits[lane] = 1'b0;
        end
      end
      shifted[path] = {{PolarResultBits{1'b0}}, bits} << info_count[ResultIndexWidth-1:0];
      stream_data[path] = partial[path] | shifted[path][PolarResultBits-1:0];
    end
    stream_write   = word_done || (flush && (info_count[ResultIndexWidth-1:0] != '0));
    stream_address = info_count[ResultIndexWidth+StreamWordWidth-1:ResultIndexWidth];
  end

  // STATE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n || begin_decode) begin
      path_count <= PathCountWidth'(1);
      info_count <= '0;
      for (int unsigned path = 0; path < Paths; path++) begin
        path_metric[path]    <= '0;
        pc[path]             <= '0;
        partial[path]        <= '0;
        llr_pointer[path]    <= '0;
        left_pointer[path]   <= '0;
        stream_pointer[path] <= '0;
        path_origin[path]    <= '0;
        path_flips[path]     <= '0;
      end
    end else if (sort_commit && sort_fork) begin
      path_count <= PathCountWidth'(unsigned'($countones(survivor_valid)));
      for (int unsigned path = 0; path < Paths; path++) begin
        path_t parent;
        logic  choice;
        parent = survivor_source[path][CandidateWidth-1:1];
        choice = survivor_source[path][0];
        if (survivor_valid[path]) begin
          path_metric[path]    <= survivor_metric[path];
          llr_pointer[path]    <= llr_pointer[parent];
          left_pointer[path]   <= left_pointer[parent];
          stream_pointer[path] <= stream_pointer[parent];
          path_origin[path]    <= path_origin[parent];
          partial[path]        <= partial[parent];
          if (pending_kind == UPDATE_INFO) begin
            pc[path]         <= pc_rotate(pc[parent], 1) ^ PcWidth'(choice);
            path_flips[path] <= path_flips[parent];
          end else begin
            pc[path]         <= pc[parent];
            path_flips[path] <= path_flips[parent] | (FlipSteps'(choice) << pending_step);
          end
        end
      end
    end else begin
      if (sort_commit) begin
        for (int unsigned path = 0; path < Paths; path++) begin
          if (survivor_valid[path]) begin
            path_metric[path] <= survivor_metric[path];
          end
        end
      end
      if (update && (update_kind == UPDATE_PC)) begin
        for (int unsigned path = 0; path < Paths; path++) begin
          pc[path] <= pc_rotate(pc[path], 1);
        end
      end
      if (update && (update_kind == UPDATE_RATE0)) begin
        for (int unsigned path = 0; path < Paths; path++) begin
          case (update_rotation)
            2'd0: pc[path] <= pc_rotate(pc[path], 1);
            2'd1: pc[path] <= pc_rotate(pc[path], 2);
            2'd2: pc[path] <= pc_rotate(pc[path], 4);
            default: pc[path] <= pc_rotate(pc[path], 3);
          endcase
        end
      end
      if (rate1_start) begin
        for (int unsigned path = 0; path < Paths; path++) begin
          path_origin[path] <= path_t'(path);
          path_flips[path]  <= '0;
        end
      end
      if (llr_own) begin
        for (int unsigned path = 0; path < Paths; path++) begin
          llr_pointer[path][llr_own_stage] <= path_t'(path);
        end
      end
      if (left_own) begin
        for (int unsigned path = 0; path < Paths; path++) begin
          left_pointer[path][left_own_stage] <= path_t'(path);
        end
      end
      if (append) begin
        info_count <= next_count;
        for (int unsigned path = 0; path < Paths; path++) begin
          partial[path] <= word_done ? shifted[path][2*PolarResultBits-1:PolarResultBits] :
              stream_data[path];
        end
      end
      if (stream_write) begin
        for (int unsigned path = 0; path < Paths; path++) begin
          stream_pointer[path][stream_address] <= path_t'(path);
        end
      end
    end
  end

endmodule
