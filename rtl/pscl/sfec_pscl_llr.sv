// Tree LLR memories of the eight paths and their f and g lanes.
module sfec_pscl_llr
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
#(
    parameter  int unsigned Lanes           = DefaultLanes,
    parameter  int unsigned MaxLog2N        = DefaultMaxLog2N,
    localparam int unsigned LlrRamAddrWidth = MaxLog2N - unsigned'($clog2(Lanes)),
    localparam int unsigned ReadWordWidth   = MaxLog2N - unsigned'($clog2(Lanes)) - 1,
    localparam int unsigned TreeStages      = MaxLog2N,
    localparam int unsigned BetaBits        = 1 << (MaxLog2N - 1)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           flop_op,
    input  logic                                           read_valid,
    input  logic                                           read_channel,
    input  logic                                           read_hold,
    input  logic      [LlrRamAddrWidth-1:0]                read_address_next,
    input  logic                                           memory_read_next,
    input  logic      [  ReadWordWidth-1:0]                read_word,
    input  logic      [     StageWidth-1:0]                op_stage,
    input  pe_mode_e                                       op_mode,
    input  logic      [     TreeStages-1:0][PathWidth-1:0] llr_pointer      [Paths],
    input  logic      [       BetaBits-1:0]                beta             [Paths],
    input  logic      [          Lanes-1:0][ LlrWidth-1:0] channel_data,
    input  logic                                           cost_clear,
    output tree_llr_t [          Lanes-1:0]                node_llr         [Paths],
    output cost_t                                          node_cost        [Paths]
);

  localparam int unsigned WordWidth = $clog2(Lanes);
  localparam int unsigned FlopStages = WordWidth;  // nodes of fewer than Lanes LLRs
  localparam int unsigned LlrRamDepth = 1 << LlrRamAddrWidth;

  typedef tree_llr_t [Lanes-1:0] llr_word_t;
  typedef logic [Lanes*PolarTreeLlrWidth-1:0] llr_bits_t;
  typedef tree_llr_t [Lanes-2:0] flop_word_t;  // small-node stages of one slot

  // READ TAGS
  logic                         data_valid;
  logic                         data_channel;
  logic                         data_hold;
  logic     [ReadWordWidth-1:0] data_word;
  logic     [   StageWidth-1:0] data_stage;
  pe_mode_e                     data_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
    end else begin
      data_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      data_channel <= read_channel;
      data_hold    <= read_hold;
      data_word    <= read_word;
      data_stage   <= op_stage;
      data_mode    <= op_mode;
    end
  end

  // PATH MEMORY
  // Every path writes its own slot at one common address, so the eight slots share one
  // wide memory, nodes of Lanes LLRs and more. The memory is split into groups of tiles, and
  // each group has its own copies of the enable and address registers. The copies are
  // kept, because synthesis would merge them into one register driving every tile. The
  // read enable and read address copies take the walk's values for the next cycle, so
  // reads keep their cycle.
  localparam int unsigned MemoryBits = Paths * Lanes * PolarTreeLlrWidth;
  localparam int unsigned Tiles = path_memory_tiles(Lanes);
  localparam int unsigned Groups = path_memory_groups(Lanes);
  localparam int unsigned GroupBits = PathTileBits * ((Tiles + Groups - 1) / Groups);

  llr_word_t                                       write_data         [Paths];
  llr_word_t                                       ram_data           [Paths];
  logic      [MemoryBits-1:0]                      ram_write_bus;
  logic      [MemoryBits-1:0]                      ram_read_bus;
  logic      [    Groups-1:0][LlrRamAddrWidth-1:0] group_read_address;

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      ram_write_bus[slot*Lanes*PolarTreeLlrWidth+:Lanes*PolarTreeLlrWidth] =
          llr_bits_t'(write_data[slot]);
      ram_data[slot] = llr_word_t'(ram_read_bus[slot*Lanes*PolarTreeLlrWidth+:Lanes*PolarTreeLlrWidth]);
    end
  end

  // OPERATION
  logic      [   StageWidth-1:0] compute_stage;
  pe_mode_e                      compute_mode;
  logic      [ReadWordWidth-1:0] compute_word;
  logic                          compute_valid;
  logic                          compute_split;
  logic      [   StageWidth-1:0] parent_stage;
  llr_word_t                     channel_word;

  assign compute_stage = flop_op ? op_stage : data_stage;
  assign compute_mode  = flop_op ? op_mode : data_mode;
  assign compute_word  = flop_op ? '0 : data_word;
  assign compute_valid = flop_op || (data_valid && !data_hold);
  assign compute_split = (compute_stage >= StageWidth'(FlopStages)) && (compute_mode != PE_PASS);
  assign parent_stage  = compute_stage + 1'b1;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      channel_word[lane] = tree_llr_t'(signed'(channel_data[lane]));
    end
  end

  // RESULT AND WRITE-BACK
  logic                       result_valid;
  logic [     StageWidth-1:0] result_stage;
  logic                       write_next;
  logic [LlrRamAddrWidth-1:0] write_address_next;

  assign write_next = compute_valid && (compute_stage >= StageWidth'(FlopStages)) &&
      (compute_mode != PE_PASS);
  assign write_address_next = LlrRamAddrWidth'(llr_ram_base(
      compute_stage, FlopStages, LlrRamDepth
  )) + LlrRamAddrWidth'(compute_word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= compute_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (compute_valid) begin
      result_stage <= compute_stage;
    end
  end

  assign write_data = node_llr;

  // MEMORY GROUPS
  for (genvar group = 0; group < Groups; group++) begin : g_group
    localparam int unsigned First = unsigned'(group) * GroupBits;
    localparam int unsigned Bits = (group == Groups - 1) ? MemoryBits - First : GroupBits;

    logic                       group_read;
    logic                       group_write;
    logic [LlrRamAddrWidth-1:0] group_write_address;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_read  <= 1'b0;
        group_write <= 1'b0;
      end else begin
        group_read  <= memory_read_next;
        group_write <= write_next;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (compute_valid) begin
        group_write_address <= write_address_next;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      group_read_address[group] <= read_address_next;
    end

    sfec_ram_1r1w #(
        .Width(Bits),
        .Depth(LlrRamDepth)
    ) u_path_memory (
        .clk  (clk),
        .we   (group_write),
        .waddr(group_write_address),
        .wdata(ram_write_bus[First+:Bits]),
        .re   (group_read),
        .raddr(group_read_address[group]),
        .rdata(ram_read_bus[First+:Bits])
    );
  end

  // PATH LANES
  logic       sum_valid;
  flop_word_t flop_values[Paths];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= result_valid && !cost_clear;
    end
  end

  for (genvar path = 0; path < Paths; path++) begin : g_path
    sfec_pscl_llr_path #(
        .Lanes   (Lanes),
        .MaxLog2N(MaxLog2N)
    ) u_lanes (
        .clk          (clk),
        .flop_op      (flop_op),
        .data_channel (data_channel),
        .hold_load    (data_valid && data_hold),
        .compute_valid(compute_valid),
        .compute_split(compute_split),
        .compute_stage(compute_stage),
        .compute_mode (compute_mode),
        .compute_word (compute_word),
        .parent_stage (parent_stage),
        .llr_pointer  (llr_pointer[path]),
        .beta         (beta[path]),
        .channel_word (channel_word),
        .ram_data     (ram_data),
        .flop_values  (flop_values),
        .result_stage (result_stage),
        .sum_valid    (sum_valid),
        .cost_clear   (cost_clear),
        .flop_value   (flop_values[path]),
        .node_llr     (node_llr[path]),
        .node_cost    (node_cost[path])
    );
  end

endmodule
