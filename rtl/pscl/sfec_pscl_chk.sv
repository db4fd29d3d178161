// Handshake, beat-count, pointer and path-count rules of the list decoder, bound into sfec_pscl.
module sfec_pscl_chk
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
#(
    parameter  int unsigned Lanes           = DefaultLanes,
    parameter  int unsigned MaxLog2N        = DefaultMaxLog2N,
    localparam int unsigned LlrRamAddrWidth = MaxLog2N - unsigned'($clog2(Lanes)),
    localparam int unsigned ReadWordWidth   = LlrRamAddrWidth - 1,
    localparam int unsigned Groups          = path_memory_groups(Lanes),
    localparam int unsigned TreeStages      = MaxLog2N,
    localparam int unsigned LeftStages      = MaxLog2N - 1,
    localparam int unsigned StreamWords     = 1 << (MaxLog2N - ResultIndexWidth)
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       in_valid,
    input logic                                                       in_ready,
    input polar_cw_t                                                  in_cw,
    input logic         [PolarBeatPositions-1:0][       LlrWidth-1:0] in_llr,
    input polar_kind_e  [PolarBeatPositions-1:0]                      in_kind,
    input logic                                                       in_last,
    input logic                                                       out_valid,
    input logic                                                       out_ready,
    input logic         [   PolarResultBits-1:0]                      out_bits,
    input logic                                                       out_last,
    input logic                                                       out_crc_ok,
    input metric_t                                                    out_metric,
    input logic         [                   3:0]                      out_crc_paths,
    input logic         [     PolarPosWidth-1:0]                      decode_info_bits,
    input logic         [    PathCountWidth-1:0]                      path_count,
    input metric_t                                                    path_metric      [Paths],
    input logic         [        TreeStages-1:0][      PathWidth-1:0] llr_pointer      [Paths],
    input logic         [        LeftStages-1:0][      PathWidth-1:0] left_pointer     [Paths],
    input logic         [       StreamWords-1:0][      PathWidth-1:0] stream_pointer   [Paths],
    input logic                                                       update,
    input update_kind_e                                               update_kind,
    input logic         [         StepWidth-1:0]                      update_step,
    input logic                                                       update_busy,
    input logic                                                       update_commit,
    input logic                                                       commit_fork,
    input logic         [             Paths-1:0]                      survivor_valid,
    input logic         [    CandidateWidth-1:0]                      survivor_source  [Paths],
    input logic         [           StepWidth:0]                      order_count,
    input logic                                                       flop_op,
    input logic                                                       data_compute,
    input logic                                                       ram_read,
    input logic                                                       ram_read_early,
    input logic         [        StageWidth-1:0]                      read_stage,
    input logic         [     ReadWordWidth-1:0]                      read_word,
    input logic                                                       read_second,
    input logic         [   LlrRamAddrWidth-1:0]                      read_half,
    input logic         [            Groups-1:0][LlrRamAddrWidth-1:0] ram_read_address,
    input logic                                                       ram_write,
    input logic         [   LlrRamAddrWidth-1:0]                      ram_write_address
);

  // HANDSHAKES
  sfec_chk_handshake #(
      .Width(unsigned'($bits(polar_cw_t)) + PolarBeatPositions * (LlrWidth + 2) + 1)
  ) u_in_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_cw, in_llr, in_kind, in_last})
  );

  sfec_chk_handshake #(
      .Width(PolarResultBits + PathMetricWidth + 4 + 2)
  ) u_out_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (out_valid),
      .ready  (out_ready),
      .payload({out_bits, out_last, out_crc_ok, out_metric, out_crc_paths})
  );

  // BEAT COUNTS
  localparam int unsigned BeatWidth = MaxLog2N - unsigned'($clog2(PolarBeatPositions)) + 1;
  localparam int unsigned OutBeatWidth = MaxLog2N - ResultIndexWidth + 1;

  logic      [   BeatWidth-1:0] in_beat;
  logic      [OutBeatWidth-1:0] out_beat;
  polar_cw_t                    first_cw;
  logic      [   BeatWidth-1:0] in_beats;
  logic      [OutBeatWidth-1:0] out_beats;

  assign in_beats = BeatWidth'((PolarPosWidth'(1'b1) << in_cw.log2_n) >> $clog2(
      PolarBeatPositions
  ));
  assign out_beats = OutBeatWidth'((decode_info_bits + PolarPosWidth'(PolarResultBits - 1)) >>
                                   ResultIndexWidth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat  <= '0;
      out_beat <= '0;
    end else begin
      if (in_valid && in_ready) begin
        in_beat <= in_last ? '0 : in_beat + 1'b1;
        if (in_beat == '0) begin
          first_cw <= in_cw;
        end
      end
      if (out_valid && out_ready) begin
        out_beat <= out_last ? '0 : out_beat + 1'b1;
      end
    end
  end

  a_in_last_on_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready |-> in_last == (in_beat == in_beats - 1'b1))
  else $error("in_last not on beat N/32 - 1 of the codeword");

  a_in_cw_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && (in_beat != '0) |-> in_cw == first_cw)
  else $error("in_cw changed within a codeword");

  a_in_size_supported :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_cw.log2_n >= 4'd5) && (in_cw.log2_n <= 4'(MaxLog2N)))
  else $error("codeword size outside 32 to %0d", 1 << MaxLog2N);

  a_out_last_on_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_last == (out_beat == out_beats - 1'b1))
  else $error("out_last not on beat ceil(K/64) - 1");

  // PATHS
  // Paths only multiply, so every live path points at slots below the path count. After
  // every committed update the best live path has metric 0.
  logic pointers_live;
  logic metric_zero;
  logic sources_distinct;

  always_comb begin
    pointers_live = 1'b1;
    metric_zero   = 1'b0;
    for (int unsigned path = 0; path < Paths; path++) begin
      if (path < path_count) begin
        if (path_metric[path] == '0) begin
          metric_zero = 1'b1;
        end
        for (int unsigned stage = 0; stage < TreeStages; stage++) begin
          pointers_live &= {1'b0, llr_pointer[path][stage]} < path_count;
        end
        for (int unsigned stage = 0; stage < LeftStages; stage++) begin
          pointers_live &= {1'b0, left_pointer[path][stage]} < path_count;
        end
        for (int unsigned word = 0; word < StreamWords; word++) begin
          pointers_live &= {1'b0, stream_pointer[path][word]} < path_count;
        end
      end
    end
    sources_distinct = 1'b1;
    for (int unsigned first = 0; first < Paths; first++) begin
      for (int unsigned second = first + 1; second < Paths; second++) begin
        if (survivor_valid[first] && survivor_valid[second] &&
            (survivor_source[first] == survivor_source[second])) begin
          sources_distinct = 1'b0;
        end
      end
    end
  end

  a_path_count_power :
  assert property (@(posedge clk) disable iff (!rst_n)
      (path_count == 1) || (path_count == 2) || (path_count == 4) || (path_count == 8))
  else $error("path count is not 1, 2, 4 or 8");

  a_pointers_live :
  assert property (@(posedge clk) disable iff (!rst_n) pointers_live)
  else $error("a live path points at a slot no live path owns");

  a_metric_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) $past(update_commit) |-> metric_zero)
  else $error("no live path has metric 0 after an update");

  a_survivors_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_commit && commit_fork |-> sources_distinct)
  else $error("one candidate became two paths");

  a_survivors_filled :
  assert property (@(posedge clk) disable iff (!rst_n) update_commit && commit_fork |-> PathCountWidth'(unsigned'($countones(
      survivor_valid
  ))) == ((path_count == PathCountWidth'(Paths)) ? path_count : path_count << 1))
  else $error("fork keeps the wrong number of paths");

  // SCHEDULE
  a_update_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) update |-> !update_busy)
  else $error("path update issued while another is in flight");

  a_rate1_order_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      update && (update_kind == UPDATE_RATE1) |-> order_count > {1'b0, update_step})
  else $error("rate-1 step issued before its position is ordered");

  a_lanes_single_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(flop_op && data_compute))
  else $error("two operations computed in one cycle");

  a_read_enable_early :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read_early == ram_read)
  else $error("path-memory read enable register differs from the walk's read");

  // Every group's address register must hold the word that the walk reads in this cycle,
  // worked out here from the walk's operation registers.
  localparam int unsigned FlopStages = $clog2(Lanes);
  localparam int unsigned LlrRamDepth = 1 << LlrRamAddrWidth;

  logic [LlrRamAddrWidth-1:0] walk_read_address;
  logic                       copies_agree;

  always_comb begin
    walk_read_address = LlrRamAddrWidth'(llr_ram_base(read_stage + 1'b1, FlopStages, LlrRamDepth)) +
        LlrRamAddrWidth'(read_word) + (read_second ? read_half : '0);
    copies_agree = 1'b1;
    for (int unsigned group = 0; group < Groups; group++) begin
      copies_agree &= ram_read_address[group] == walk_read_address;
    end
  end

  a_read_address_copies :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> copies_agree)
  else $error("path-memory read address register differs from the walk's address");

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read && ram_write |-> ram_read_address[0] != ram_write_address)
  else $error("path memory read of a word written in the same cycle");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_ready, out_valid, update, update_commit, flop_op, ram_read, ram_write}
  ))
  else $error("decoder control is unknown");

endmodule

bind sfec_pscl sfec_pscl_chk #(
    .Lanes   (Lanes),
    .MaxLog2N(MaxLog2N)
) u_pscl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (pol.in_valid),
    .in_ready         (pol.in_ready),
    .in_cw            (pol.in_cw),
    .in_llr           (pol.in_llr),
    .in_kind          (pol.in_kind),
    .in_last          (pol.in_last),
    .out_valid        (pol.out_valid),
    .out_ready        (pol.out_ready),
    .out_bits         (pol.out_bits),
    .out_last         (pol.out_last),
    .out_crc_ok       (pol.out_crc_ok),
    .out_metric       (pol.out_metric),
    .out_crc_paths    (pol.out_crc_paths),
    .decode_info_bits (decode_cw.info_bits),
    .path_count       (path_count),
    .path_metric      (path_metric),
    .llr_pointer      (llr_pointer),
    .left_pointer     (left_pointer),
    .stream_pointer   (stream_pointer),
    .update           (update),
    .update_kind      (update_kind),
    .update_step      (update_step),
    .update_busy      (update_busy),
    .update_commit    (update_commit),
    .commit_fork      (u_paths.sort_fork),
    .survivor_valid   (u_paths.survivor_valid),
    .survivor_source  (u_paths.survivor_source),
    .order_count      (order_count),
    .flop_op          (flop_op),
    .data_compute     (u_llr.data_valid && !u_llr.data_hold),
    .ram_read         (read_valid && !read_channel),
    .ram_read_early   (u_llr.g_group[0].group_read),
    .read_stage       (op_stage),
    .read_word        (read_word),
    .read_second      (u_walk.op_second),
    .read_half        (u_walk.op_half),
    .ram_read_address (u_llr.group_read_address),
    .ram_write        (u_llr.g_group[0].group_write),
    .ram_write_address(u_llr.g_group[0].group_write_address)
);
