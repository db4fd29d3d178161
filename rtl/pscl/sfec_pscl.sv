// Eight-path successive-cancellation list decoder for the polar decode pipeline.
module sfec_pscl
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
#(
    parameter int unsigned Lanes    = DefaultLanes,    // processing elements per path
    parameter int unsigned MaxLog2N = DefaultMaxLog2N
) (
    input logic                 clk,
    input logic                 rst_n,
          sfec_polar_if.decoder pol
);

  localparam int unsigned WordWidth = $clog2(Lanes);
  localparam int unsigned NodeWidth = MaxLog2N;
  localparam int unsigned ChannelWordWidth = MaxLog2N - WordWidth;
  localparam int unsigned LlrRamAddrWidth = MaxLog2N - WordWidth;
  localparam int unsigned ReadWordWidth = MaxLog2N - WordWidth - 1;
  localparam int unsigned BetaBits = 1 << (MaxLog2N - 1);
  localparam int unsigned TreeStages = MaxLog2N;
  localparam int unsigned LeftStages = MaxLog2N - 1;
  localparam int unsigned StreamWordWidth = MaxLog2N - ResultIndexWidth;
  localparam int unsigned StreamWords = 1 << StreamWordWidth;

  // SIZE CHECKS
  if ((Lanes & (Lanes - 1)) != 0 || Lanes < 8 || Lanes > PolarResultBits) begin : g_lanes_check
    $error("Lanes must be a power of two from 8 to %0d", PolarResultBits);
  end

  if (MaxLog2N > PolarMaxLog2N || MaxLog2N < WordWidth + 2 || MaxLog2N < ResultIndexWidth + 1)
  begin : g_size_check
    $error("MaxLog2N must be at least log2(Lanes) + 2 and 7, and at most %0d", PolarMaxLog2N);
  end

  // INPUT BUFFERS
  logic                                           decode_ready;
  polar_cw_t                                      decode_cw;
  logic                                           decode_release;
  logic      [      StageWidth-1:0]               class_stage;
  logic      [       NodeWidth-1:0]               class_node;
  logic                                           class_frozen;
  logic                                           class_info;
  logic                                           read_valid;
  logic                                           read_channel;
  logic      [ChannelWordWidth-1:0]               channel_word;
  logic      [           Lanes-1:0][LlrWidth-1:0] channel_data;

  sfec_pscl_load #(
      .Lanes   (Lanes),
      .MaxLog2N(MaxLog2N)
  ) u_load (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (pol.in_valid),
      .in_ready      (pol.in_ready),
      .in_cw         (pol.in_cw),
      .in_llr        (pol.in_llr),
      .in_kind       (pol.in_kind),
      .in_last       (pol.in_last),
      .decode_ready  (decode_ready),
      .decode_cw     (decode_cw),
      .decode_release(decode_release),
      .class_stage   (class_stage),
      .class_node    (class_node),
      .class_frozen  (class_frozen),
      .class_info    (class_info),
      .channel_read  (read_valid && read_channel),
      .channel_word  (channel_word),
      .channel_data  (channel_data)
  );

  // WALK
  logic                               begin_decode;
  logic                               flop_op;
  logic                               read_hold;
  logic         [LlrRamAddrWidth-1:0] read_address_next;
  logic                               memory_read_next;
  logic         [  ReadWordWidth-1:0] read_word;
  logic         [     StageWidth-1:0] op_stage;
  pe_mode_e                           op_mode;
  logic                               cost_clear;
  logic                               llr_own;
  logic                               update;
  update_kind_e                       update_kind;
  logic         [                1:0] update_rotation;
  logic         [      StepWidth-1:0] update_step;
  logic                               update_busy;
  logic                               update_commit;
  logic                               rate1_start;
  logic         [        StepWidth:0] order_count;
  logic                               rate1_end;
  logic                               beta_zero;
  logic                               store_left;
  logic                               combine;
  logic         [     StageWidth-1:0] node_stage;
  logic                               append;
  logic         [     StageWidth-1:0] append_stage;
  logic                               flush;
  logic                               end_start;
  logic                               end_done;

  sfec_pscl_walk #(
      .Lanes   (Lanes),
      .MaxLog2N(MaxLog2N)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .decode_ready     (decode_ready),
      .decode_log2_n    (decode_cw.log2_n),
      .decode_has_pc    (decode_cw.has_pc),
      .decode_release   (decode_release),
      .class_stage      (class_stage),
      .class_node       (class_node),
      .class_frozen     (class_frozen),
      .class_info       (class_info),
      .begin_decode     (begin_decode),
      .flop_op          (flop_op),
      .read_valid       (read_valid),
      .read_channel     (read_channel),
      .read_hold        (read_hold),
      .read_address_next(read_address_next),
      .memory_read_next (memory_read_next),
      .channel_word     (channel_word),
      .read_word        (read_word),
      .op_stage         (op_stage),
      .op_mode          (op_mode),
      .cost_clear       (cost_clear),
      .llr_own          (llr_own),
      .update           (update),
      .update_kind      (update_kind),
      .update_rotation  (update_rotation),
      .update_step      (update_step),
      .update_busy      (update_busy),
      .update_commit    (update_commit),
      .rate1_start      (rate1_start),
      .order_count      (order_count),
      .rate1_end        (rate1_end),
      .beta_zero        (beta_zero),
      .store_left       (store_left),
      .combine          (combine),
      .node_stage       (node_stage),
      .append           (append),
      .append_stage     (append_stage),
      .flush            (flush),
      .end_start        (end_start),
      .end_done         (end_done)
  );

  // TREE LLRS
  logic      [TreeStages-1:0][PathWidth-1:0] llr_pointer[Paths];
  logic      [  BetaBits-1:0]                beta       [Paths];
  tree_llr_t [     Lanes-1:0]                node_llr   [Paths];
  cost_t                                     node_cost  [Paths];

  sfec_pscl_llr #(
      .Lanes   (Lanes),
      .MaxLog2N(MaxLog2N)
  ) u_llr (
      .clk              (clk),
      .rst_n            (rst_n),
      .flop_op          (flop_op),
      .read_valid       (read_valid),
      .read_channel     (read_channel),
      .read_hold        (read_hold),
      .read_address_next(read_address_next),
      .memory_read_next (memory_read_next),
      .read_word        (read_word),
      .op_stage         (op_stage),
      .op_mode          (op_mode),
      .llr_pointer      (llr_pointer),
      .beta             (beta),
      .channel_data     (channel_data),
      .cost_clear       (cost_clear),
      .node_llr         (node_llr),
      .node_cost        (node_cost)
  );

  // RATE-1 ORDER
  logic       [WordWidth-1:0] order_position [Paths][FlipSteps];
  magnitude_t                 order_magnitude[Paths][FlipSteps];

  sfec_pscl_order #(
      .Lanes(Lanes)
  ) u_order (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (rate1_start),
      .node_stage     (node_stage),
      .node_llr       (node_llr),
      .order_position (order_position),
      .order_magnitude(order_magnitude),
      .order_count    (order_count)
  );

  // PATHS
  logic                                         bit_valid;
  logic    [          Paths-1:0]                bit_value;
  logic    [ PathCountWidth-1:0]                path_count;
  metric_t                                      path_metric    [Paths];
  logic    [     LeftStages-1:0][PathWidth-1:0] left_pointer   [Paths];
  logic    [    StreamWords-1:0][PathWidth-1:0] stream_pointer [Paths];
  path_t                                        path_origin    [Paths];
  logic    [      FlipSteps-1:0]                path_flips     [Paths];
  logic    [  PolarPosWidth-1:0]                info_count;
  logic                                         stream_write;
  logic    [StreamWordWidth-1:0]                stream_address;
  logic    [PolarResultBits-1:0]                stream_data    [Paths];

  sfec_pscl_paths #(
      .Lanes   (Lanes),
      .MaxLog2N(MaxLog2N)
  ) u_paths (
      .clk            (clk),
      .rst_n          (rst_n),
      .begin_decode   (begin_decode),
      .update         (update),
      .update_kind    (update_kind),
      .update_rotation(update_rotation),
      .update_step    (update_step),
      .update_busy    (update_busy),
      .update_commit  (update_commit),
      .node_llr       (node_llr),
      .node_cost      (node_cost),
      .order_magnitude(order_magnitude),
      .rate1_start    (rate1_start),
      .llr_own        (llr_own),
      .llr_own_stage  (op_stage),
      .left_own       (store_left),
      .left_own_stage (node_stage),
      .append         (append),
      .append_stage   (append_stage),
      .beta           (beta),
      .flush          (flush),
      .bit_valid      (bit_valid),
      .bit_value      (bit_value),
      .path_count     (path_count),
      .path_metric    (path_metric),
      .llr_pointer    (llr_pointer),
      .left_pointer   (left_pointer),
      .stream_pointer (stream_pointer),
      .path_origin    (path_origin),
      .path_flips     (path_flips),
      .info_count     (info_count),
      .stream_write   (stream_write),
      .stream_address (stream_address),
      .stream_data    (stream_data)
  );

  // PARTIAL SUMS
  sfec_pscl_beta #(
      .Lanes   (Lanes),
      .MaxLog2N(MaxLog2N)
  ) u_beta (
      .clk           (clk),
      .beta_zero     (beta_zero),
      .bit_valid     (bit_valid),
      .bit_value     (bit_value),
      .rate1_end     (rate1_end),
      .store_left    (store_left),
      .combine       (combine),
      .stage         (node_stage),
      .left_pointer  (left_pointer),
      .path_origin   (path_origin),
      .path_flips    (path_flips),
      .order_position(order_position),
      .node_llr      (node_llr),
      .beta          (beta)
  );

  // RESULT
  sfec_pscl_out #(
      .MaxLog2N(MaxLog2N)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .stream_write  (stream_write),
      .stream_address(stream_address),
      .stream_data   (stream_data),
      .start         (end_start),
      .info_bits     (decode_cw.info_bits),
      .crc11         (decode_cw.crc11),
      .info_count    (info_count),
      .path_count    (path_count),
      .path_metric   (path_metric),
      .stream_pointer(stream_pointer),
      .done          (end_done),
      .out_valid     (pol.out_valid),
      .out_ready     (pol.out_ready),
      .out_bits      (pol.out_bits),
      .out_last      (pol.out_last),
      .out_crc_ok    (pol.out_crc_ok),
      .out_metric    (pol.out_metric),
      .out_crc_paths (pol.out_crc_paths)
  );

endmodule
