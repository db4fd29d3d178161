// Reads a filled half in engine layout, one 32-lane group of one column a cycle.
module sfec_ldrr_readout
  import sfec_pkg::*;
  import sfec_ldrr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    block_valid,
    output logic    block_start,
    input  cb_cmd_t block_cmd,
    output logic    next_half,
    output logic    released,
    output logic    released_half,

    output logic                            store_half,
    output logic   [1:0]                    store_re,
    output logic   [1:0][BankAddrWidth-1:0] store_raddr,
    input  logic   [1:0]                    store_written,
    input  lanes_t [1:0]                    store_rdata,

    sfec_llr_if.source llr_out
);

  localparam int unsigned OutputDepth = 4;
  localparam int unsigned OutputCountWidth = $clog2(OutputDepth + 1);
  localparam int unsigned BaseWidth = PosWidth + 2;
  localparam int unsigned LaneLimitWidth = LaneCountWidth;

  typedef logic signed [BaseWidth-1:0] base_t;
  typedef logic [2*WordLanes-1:0][LlrWidth-1:0] window_t;

  localparam logic [ColumnWidth-1:0] PuncturedColumns = 2;

  typedef struct packed {
    logic                   sop;
    logic                   eop;
    logic [ColumnWidth-1:0] column;
    logic [GroupWidth-1:0]  group;
    lanes_t                 llr;
  } out_beat_t;

  // Lanes of the group that lie below a position
  function automatic logic [LaneLimitWidth-1:0] lanes_below(base_t limit, base_t base);
    base_t difference;
    difference = limit - base;
    if (difference < 0) begin
      return '0;
    end else if (difference > base_t'(WordLanes)) begin
      return LaneLimitWidth'(WordLanes);
    end
    return LaneLimitWidth'($unsigned(difference));
  endfunction

  // BLOCK STATE
  logic                         read_half_q;
  logic                         block_half_q;
  logic                         active_q;
  logic  [     ColumnWidth-1:0] column_q;
  logic  [      GroupWidth-1:0] group_q;
  logic  [     ColumnWidth-1:0] columns_last_q;
  logic  [      GroupWidth-1:0] groups_last_q;
  base_t                        column_base_q;
  base_t                        base_q;
  base_t                        z_q;
  base_t                        filler_start_q;
  base_t                        filler_end_q;
  base_t                        ncb_q;
  logic                         cmd_ready;

  // OUTPUT QUEUE
  logic                         r1_valid_q;
  logic  [OutputCountWidth-1:0] output_count;
  logic                         issue;
  logic                         issue_last;
  logic                         output_ready;  // checked, never low when a beat arrives

  // The block start already waits for room in the command queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [                 1:0] command_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue = active_q &&
                 (output_count + OutputCountWidth'(r1_valid_q) < OutputCountWidth'(OutputDepth));
  assign issue_last = (column_q == columns_last_q) && (group_q == groups_last_q);

  assign block_start = !active_q && block_valid && cmd_ready;
  assign next_half = read_half_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_half_q <= 1'b0;
      block_half_q <= 1'b0;
      active_q <= 1'b0;
      column_q <= '0;
      group_q <= '0;
      columns_last_q <= '0;
      groups_last_q <= '0;
      column_base_q <= '0;
      base_q <= '0;
      z_q <= '0;
      filler_start_q <= '0;
      filler_end_q <= '0;
      ncb_q <= '0;
    end else if (block_start) begin
      read_half_q <= !read_half_q;
      block_half_q <= read_half_q;
      active_q <= 1'b1;
      column_q <= '0;
      group_q <= '0;
      columns_last_q <= ColumnWidth'(block_cmd.base_graph ? Bg2InfoColumns : Bg1InfoColumns) +
                        ColumnWidth'(block_cmd.rows) - 1'b1;
      groups_last_q <= GroupWidth'((block_cmd.z + ZWidth'(WordLanes - 1)) >> LaneIndexWidth) - 1'b1;
      column_base_q <= -base_t'({block_cmd.z, 1'b0});
      base_q <= -base_t'({block_cmd.z, 1'b0});
      z_q <= base_t'(block_cmd.z);
      filler_start_q <= base_t'(block_cmd.k_prime) - base_t'({block_cmd.z, 1'b0});
      filler_end_q <= base_t'(block_cmd.k) - base_t'({block_cmd.z, 1'b0});
      ncb_q <= base_t'(block_cmd.ncb);
    end else if (issue) begin
      if (issue_last) begin
        active_q <= 1'b0;
      end
      if (group_q == groups_last_q) begin
        group_q <= '0;
        column_q <= column_q + 1'b1;
        column_base_q <= column_base_q + z_q;
        base_q <= column_base_q + z_q;
      end else begin
        group_q <= group_q + 1'b1;
        base_q  <= base_q + base_t'(WordLanes);
      end
    end
  end

  // R0 READ
  logic                                     punctured;
  logic  [WordWidth-1:0]                    word;
  base_t                                    next_word_base;
  logic                                     first_read;
  logic                                     second_read;
  logic  [          1:0][BankAddrWidth-1:0] read_address;

  assign punctured = (column_q < PuncturedColumns);
  assign word = $unsigned(base_q[PosWidth-1:LaneIndexWidth]);
  assign next_word_base = base_t'({word, {LaneIndexWidth{1'b0}}}) + base_t'(WordLanes);
  assign first_read = issue && !punctured && (base_q < ncb_q);
  assign second_read = issue && !punctured && (next_word_base < ncb_q);

  always_comb begin
    if (!word[0]) begin
      read_address[0] = word[WordWidth-1:1];
      read_address[1] = word[WordWidth-1:1];
      store_re[0] = first_read;
      store_re[1] = second_read;
    end else begin
      read_address[0] = word[WordWidth-1:1] + 1'b1;
      read_address[1] = word[WordWidth-1:1];
      store_re[0] = second_read;
      store_re[1] = first_read;
    end
  end

  assign store_half  = block_half_q;
  assign store_raddr = read_address;

  // R1 SELECT
  logic                      r1_sop_q;
  logic                      r1_eop_q;
  logic                      r1_half_q;
  logic [   ColumnWidth-1:0] r1_column_q;
  logic [    GroupWidth-1:0] r1_group_q;
  logic                      r1_punctured_q;
  logic                      r1_odd_q;
  logic [LaneIndexWidth-1:0] r1_offset_q;
  logic [               1:0] r1_valid_word_q;  // word of lane 0, word after it
  logic [LaneLimitWidth-1:0] r1_lanes_q;
  logic [LaneLimitWidth-1:0] r1_filler_start_q;
  logic [LaneLimitWidth-1:0] r1_filler_end_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r1_sop_q   <= 1'b0;
      r1_eop_q   <= 1'b0;
      r1_half_q  <= 1'b0;
    end else begin
      r1_valid_q <= issue;
      if (issue) begin
        r1_sop_q  <= (column_q == '0) && (group_q == '0);
        r1_eop_q  <= issue_last;
        r1_half_q <= block_half_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      r1_column_q <= column_q;
      r1_group_q <= group_q;
      r1_punctured_q <= punctured;
      r1_odd_q <= word[0];
      r1_offset_q <= $unsigned(base_q[LaneIndexWidth-1:0]);
      r1_valid_word_q[0] <= first_read && (word[0] ? store_written[1] : store_written[0]);
      r1_valid_word_q[1] <= second_read && (word[0] ? store_written[0] : store_written[1]);
      r1_lanes_q <= lanes_below(z_q, base_t'({group_q, {LaneIndexWidth{1'b0}}}));
      r1_filler_start_q <= lanes_below(filler_start_q, base_q);
      r1_filler_end_q <= lanes_below(filler_end_q, base_q);
    end
  end

  lanes_t  first_word;
  lanes_t  second_word;
  window_t window;
  lanes_t  r1_llr;

  // Positions at or above Ncb are never written, so they read as zero like untouched words
  assign first_word = !r1_valid_word_q[0] ? lanes_t'('0) : store_rdata[r1_odd_q];
  assign second_word = !r1_valid_word_q[1] ? lanes_t'('0) : store_rdata[!r1_odd_q];
  assign window = window_t'({second_word, first_word});

  always_comb begin
    for (int unsigned lane = 0; lane < WordLanes; lane++) begin
      logic [LaneLimitWidth-1:0] index;
      index = LaneLimitWidth'(lane);
      if (r1_punctured_q || index >= r1_lanes_q) begin
        r1_llr[lane] = '0;
      end else if (index >= r1_filler_start_q && index < r1_filler_end_q) begin
        r1_llr[lane] = llr_t'(LlrMax);
      end else begin
        r1_llr[lane] = window[lane+32'(r1_offset_q)];
      end
    end
  end

  assign released = r1_valid_q && r1_eop_q;
  assign released_half = r1_half_q;

  // OUTPUT
  out_beat_t r1_beat;
  out_beat_t out_beat;
  logic      out_valid;
  logic      cmd_valid;

  assign r1_beat.sop = r1_sop_q;
  assign r1_beat.eop = r1_eop_q;
  assign r1_beat.column = r1_column_q;
  assign r1_beat.group = r1_group_q;
  assign r1_beat.llr = r1_llr;

  sfec_fifo #(
      .Width($bits(out_beat_t)),
      .Depth(OutputDepth)
  ) u_output (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r1_valid_q),
      .in_ready (output_ready),
      .in_data  (r1_beat),
      .out_valid(out_valid),
      .out_ready(llr_out.ready && cmd_valid),
      .out_data (out_beat),
      .count    (output_count)
  );

  sfec_fifo #(
      .Width($bits(cb_cmd_t)),
      .Depth(2)
  ) u_commands (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (block_start),
      .in_ready (cmd_ready),
      .in_data  (block_cmd),
      .out_valid(cmd_valid),
      .out_ready(llr_out.ready && out_valid && out_beat.eop),
      .out_data (llr_out.cmd),
      .count    (command_count)
  );

  assign llr_out.valid  = out_valid && cmd_valid;
  assign llr_out.sop    = out_beat.sop;
  assign llr_out.eop    = out_beat.eop;
  assign llr_out.column = out_beat.column;
  assign llr_out.group  = out_beat.group;
  assign llr_out.llr    = out_beat.llr;

endmodule
