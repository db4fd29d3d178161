// Port and block-order rules of rate recovery, bound into sfec_ldrr.
module sfec_ldrr_chk
  import sfec_pkg::*;
#(
    parameter  int unsigned BufferBeats = 128,
    localparam int unsigned CreditWidth = $clog2(BufferBeats + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic    cb_valid,
    input logic    cb_ready,
    input cb_cmd_t cb_cmd,

    input logic rsp_valid,
    input logic rsp_ready,

    input logic                         llr_valid,
    input logic                         llr_ready,
    input logic                         llr_sop,
    input logic                         llr_eop,
    input cb_cmd_t                      llr_cmd,
    input logic       [ColumnWidth-1:0] llr_column,
    input logic       [ GroupWidth-1:0] llr_group,
    input llr_group_t                   llr_data,

    input logic       evt_valid,
    input job_event_e evt_code,

    input logic [CreditWidth-1:0] reserved,
    input logic [            1:0] acc_re,
    input logic                   acc_read_half,
    input logic [            1:0] acc_we,
    input logic                   acc_write_half,
    input logic [            1:0] out_re,
    input logic                   out_half,

    input logic beat_push,
    input logic beat_room,
    input logic divide_start,
    input logic divide_ready,
    input logic out_beat_pending,
    input logic out_output_ready
);

  localparam int unsigned BlockCountWidth = 16;
  localparam logic [LlrWidth-1:0] LlrOutOfRange = 6'b100000;
  localparam logic [ColumnWidth-1:0] PuncturedColumns = 2;
  localparam logic [ZWidth-1:0] MinZ = 2;

  typedef struct packed {
    logic                   sop;
    logic                   eop;
    cb_cmd_t                cmd;
    logic [ColumnWidth-1:0] column;
    logic [GroupWidth-1:0]  group;
    llr_group_t             llr;
  } llr_beat_t;

  // HANDSHAKES
  sfec_chk_handshake #(
      .Width($bits(cb_cmd_t))
  ) u_cb_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cb_valid),
      .ready  (cb_ready),
      .payload(cb_cmd)
  );

  sfec_chk_handshake #(
      .Width($bits(llr_beat_t))
  ) u_llr_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (llr_valid),
      .ready  (llr_ready),
      .payload({llr_sop, llr_eop, llr_cmd, llr_column, llr_group, llr_data})
  );

  // COMMANDS
  // The planner guarantees these, and the filler range must lie below Ncb
  logic [KWidth-1:0] info_bits;
  logic [KWidth+1:0] buffer_bits;
  logic              qm_legal;
  logic              command_legal;

  assign info_bits = KWidth'(cb_cmd.base_graph ? Bg2InfoColumns : Bg1InfoColumns) *
      KWidth'(cb_cmd.z);
  assign buffer_bits = (KWidth + 2)'(cb_cmd.base_graph ? Bg2Columns - 2 : Bg1Columns - 2) *
      (KWidth + 2)'(cb_cmd.z);
  assign qm_legal = cb_cmd.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8};
  assign command_legal = qm_legal && cb_cmd.e != '0 && 32'(cb_cmd.e) % 32'(cb_cmd.qm) == 0 &&
      cb_cmd.z >= MinZ && cb_cmd.z <= ZWidth'(NumLanes) && cb_cmd.k == info_bits &&
      cb_cmd.k_prime > KWidth'({cb_cmd.z, 1'b0}) && cb_cmd.k_prime <= cb_cmd.k &&
      32'(cb_cmd.ncb) + 32'({cb_cmd.z, 1'b0}) > 32'(cb_cmd.k) &&
      32'(cb_cmd.ncb) <= 32'(buffer_bits) && cb_cmd.k0 < cb_cmd.ncb;

  a_command_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cb_valid && !cb_cmd.skip |-> command_legal)
  else $error("block command outside the range rate recovery handles");

  // READS
  a_response_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_ready)
  else $error("read data refused");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= CreditWidth'(BufferBeats))
  else $error("more beats reserved than the beat buffer holds");

  // BLOCK ORDER
  logic                       in_block_q;
  logic [    ColumnWidth-1:0] column_q;
  logic [     GroupWidth-1:0] group_q;
  logic [    ColumnWidth-1:0] columns_last_q;
  logic [     GroupWidth-1:0] groups_last_q;
  logic [         ZWidth-1:0] z_q;
  logic [BlockCountWidth-1:0] pending_q;
  logic [    ColumnWidth-1:0] expected_column;
  logic [     GroupWidth-1:0] expected_group;
  logic [    ColumnWidth-1:0] columns_last;
  logic [     GroupWidth-1:0] groups_last;
  logic [         ZWidth-1:0] z;
  logic                       beat;

  assign beat = llr_valid && llr_ready;
  assign expected_column = llr_sop ? '0 : column_q;
  assign expected_group = llr_sop ? '0 : group_q;
  assign columns_last = llr_sop ?
      ColumnWidth'(llr_cmd.base_graph ? Bg2InfoColumns : Bg1InfoColumns) +
      ColumnWidth'(llr_cmd.rows) - 1'b1 : columns_last_q;
  assign groups_last = llr_sop ? GroupWidth'((32'(llr_cmd.z) + GroupLanes - 1) / GroupLanes - 1) :
                                 groups_last_q;
  assign z = llr_sop ? llr_cmd.z : z_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
      column_q <= '0;
      group_q <= '0;
      columns_last_q <= '0;
      groups_last_q <= '0;
      z_q <= '0;
      pending_q <= '0;
    end else begin
      if (beat) begin
        in_block_q <= !llr_eop;
        columns_last_q <= columns_last;
        groups_last_q <= groups_last;
        z_q <= z;
        if (llr_group == groups_last) begin
          group_q  <= '0;
          column_q <= llr_column + 1'b1;
        end else begin
          group_q  <= llr_group + 1'b1;
          column_q <= llr_column;
        end
      end
      pending_q <= pending_q + BlockCountWidth'(cb_valid && cb_ready) -
                   BlockCountWidth'(beat && llr_eop);
    end
  end

  a_sop_starts_block :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> llr_sop == !in_block_q)
  else $error("sop does not match the block boundary");

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid |-> llr_column == expected_column && llr_group == expected_group)
  else $error("beat out of column and group order");

  a_eop_ends_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid |-> llr_eop == (llr_column == columns_last && llr_group == groups_last))
  else $error("eop does not match the last beat of the block");

  a_block_was_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid && llr_eop |-> pending_q != '0 || (cb_valid && cb_ready))
  else $error("block leaves before its command arrived");

  // LANE VALUES
  logic lanes_in_range;
  logic lanes_beyond_z_zero;
  logic punctured_zero;

  always_comb begin
    lanes_in_range = 1'b1;
    lanes_beyond_z_zero = 1'b1;
    for (int unsigned lane = 0; lane < GroupLanes; lane++) begin
      if (llr_data[lane] == LlrOutOfRange) begin
        lanes_in_range = 1'b0;
      end
      if (32'(llr_group) * GroupLanes + lane >= 32'(z) && llr_data[lane] != '0) begin
        lanes_beyond_z_zero = 1'b0;
      end
    end
    punctured_zero = (llr_column >= PuncturedColumns) || (llr_data == '0);
  end

  a_lanes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> lanes_in_range)
  else $error("LLR of -32 on the output");

  a_lanes_beyond_z :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> lanes_beyond_z_zero)
  else $error("lane at or above Z is not zero");

  a_punctured_columns :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> punctured_zero)
  else $error("columns 0 and 1 are not zero");

  // ACCUMULATION HALVES
  a_halves_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|acc_re) && (|out_re) |-> acc_read_half != out_half)
  else $error("accumulation and read-out share a half");

  a_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|acc_we) && (|out_re) |-> acc_write_half != out_half)
  else $error("accumulation writes the half being read out");

  // INTERNAL QUEUES
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_room)
  else $error("returned beat finds the beat buffer full");

  a_output_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_beat_pending |-> out_output_ready)
  else $error("read-out beat returns into a full queue");

  a_divider_free :
  assert property (@(posedge clk) disable iff (!rst_n) divide_start |-> divide_ready)
  else $error("divider started while busy");

  // EVENTS
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt_code == EVT_LLR_READ_ERROR)
  else $error("unexpected event code");

endmodule

bind sfec_ldrr sfec_ldrr_chk #(
    .BufferBeats(BufferBeats)
) u_ldrr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cb_valid        (cb.valid),
    .cb_ready        (cb.ready),
    .cb_cmd          (cb.cmd),
    .rsp_valid       (llr_rd.rsp_valid),
    .rsp_ready       (llr_rd.rsp_ready),
    .llr_valid       (llr_out.valid),
    .llr_ready       (llr_out.ready),
    .llr_sop         (llr_out.sop),
    .llr_eop         (llr_out.eop),
    .llr_cmd         (llr_out.cmd),
    .llr_column      (llr_out.column),
    .llr_group       (llr_out.group),
    .llr_data        (llr_out.llr),
    .evt_valid       (evt.valid),
    .evt_code        (evt.code),
    .reserved        (u_fetch.reserved_q),
    .acc_re          (acc_re),
    .acc_read_half   (acc_read_half),
    .acc_we          (acc_we),
    .acc_write_half  (acc_write_half),
    .out_re          (out_re),
    .out_half        (out_half),
    .beat_push       (beat_in_valid),
    .beat_room       (beat_room),
    .divide_start    (u_setup.divide_start),
    .divide_ready    (u_setup.divide_ready),
    .out_beat_pending(u_readout.r1_valid_q),
    .out_output_ready(u_readout.output_ready)
);

bind sfec_ldrr sfec_dma_client_rd_chk u_llr_rd_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(llr_rd.req_valid),
    .req_ready(llr_rd.req_ready),
    .req_addr (llr_rd.req_addr),
    .req_len  (llr_rd.req_len),
    .rsp_valid(llr_rd.rsp_valid),
    .rsp_ready(llr_rd.rsp_ready)
);
