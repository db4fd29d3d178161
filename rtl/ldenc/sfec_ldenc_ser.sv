// Walks the circular buffer from k0 by columns and writes it, fillers removed, as 64-bit words.
module sfec_ldenc_ser
  import sfec_pkg::*;
  import sfec_ldenc_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    // The stream fields of the context belong to the output stage
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_ctx_t                      ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          done,
    // BANK
    output logic                          bank_en,
    output logic     [EncColumnWidth-1:0] bank_column,
    input  logic     [      NumLanes-1:0] bank_rdata,
    // LINEAR BUFFER
    output logic     [               1:0] word_we,      // word_index and the word after it
    output logic     [   LinearWidth-1:0] word_index,
    output logic     [    2*WordBits-1:0] word_data
);

  localparam int unsigned PairBits = 2 * WordBits;
  localparam int unsigned AccWidth = NumLanes + PairBits;
  localparam int unsigned FillWidth = $clog2(AccWidth + 1);
  localparam int unsigned LaneCountWidth = ZWidth + 1;
  localparam logic [LinearWidth-1:0] TwoWords = 2;

  // COLUMN WALK
  logic                      active_q;
  logic [EncColumnWidth-1:0] column_q;
  logic [  CodedBitsWidth:0] inserted_q;  // buffer bits taken into the packer so far
  logic [   LinearWidth-1:0] words_q;
  logic [   LinearWidth-1:0] words_needed;
  logic [LaneCountWidth-1:0] lanes;
  logic [EncColumnWidth-1:0] info_columns;
  logic                      walking;
  logic                      issue;
  logic                      skip;
  logic                      step;

  assign info_columns = ctx.cmd.base_graph ? EncColumnWidth'(Bg2InfoColumns) :
      EncColumnWidth'(Bg1InfoColumns);
  assign words_needed = LinearWidth'((ctx.emit_bits + (CodedBitsWidth + 1)'(WordBits - 1)) >> 6);

  always_comb begin
    if (column_q >= info_columns) begin
      lanes = (column_q == ctx.end_column) ? ctx.end_lanes : LaneCountWidth'(ctx.cmd.z);
    end else if (column_q < ctx.fill_column) begin
      lanes = LaneCountWidth'(ctx.cmd.z);
    end else if (column_q == ctx.fill_column) begin
      lanes = LaneCountWidth'(ctx.fill_lanes);
    end else begin
      lanes = '0;
    end
  end

  // ARRIVAL AND PACKING
  // The bank output holds until the next read, so a column waits there until the packer
  // has room.
  logic                      arrive_q;
  logic [LaneCountWidth-1:0] arrive_lanes_q;
  logic [      AccWidth-1:0] acc_q;
  logic [     FillWidth-1:0] fill_q;
  logic                      pop_word;
  logic                      pop_pair;
  logic [   LinearWidth-1:0] words_left;
  logic [     FillWidth-1:0] fill_after;
  logic                      insert;
  logic [      NumLanes-1:0] lane_mask;
  logic                      flushing;

  assign walking = active_q && (inserted_q < ctx.emit_bits);
  // Two words leave a cycle while the packer holds them, so a 384-lane column takes three
  // cycles.
  assign words_left = words_needed - words_q;
  assign pop_pair = active_q && (words_left >= TwoWords) && (fill_q >= FillWidth'(PairBits));
  assign pop_word = active_q && (words_left != '0) &&
      ((fill_q >= FillWidth'(WordBits)) || (!walking && !arrive_q && (fill_q != '0)));
  assign fill_after = pop_pair ? fill_q - FillWidth'(PairBits) :
      (pop_word ? ((fill_q >= FillWidth'(WordBits)) ? fill_q - FillWidth'(WordBits) : '0) :
      fill_q);
  assign insert = arrive_q && (fill_after < FillWidth'(PairBits));
  assign skip = walking && (lanes == '0);
  assign issue = walking && (lanes != '0) && (!arrive_q || insert);
  assign step = skip || issue;
  assign flushing = !walking && !arrive_q;
  assign lane_mask = ~(NumLanes'('1) << arrive_lanes_q);

  assign bank_en = issue;
  assign bank_column = column_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      arrive_q <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
      end else if (done) begin
        active_q <= 1'b0;
      end
      if (issue) begin
        arrive_q <= 1'b1;
      end else if (insert) begin
        arrive_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      column_q   <= ctx.start_column;
      inserted_q <= '0;
      words_q    <= '0;
      acc_q      <= '0;
      fill_q     <= '0;
    end else begin
      if (step) begin
        column_q   <= (column_q == ctx.end_column) ? EncColumnWidth'(2) : column_q + 1'b1;
        inserted_q <= inserted_q + (CodedBitsWidth + 1)'(lanes);
      end
      if (issue) arrive_lanes_q <= lanes;
      if (pop_word || insert) begin
        acc_q <= (pop_pair ? (acc_q >> PairBits) : (pop_word ? (acc_q >> WordBits) : acc_q)) |
            (insert ? (AccWidth'(bank_rdata & lane_mask) << fill_after) : '0);
        fill_q <= fill_after + (insert ? arrive_lanes_q : '0);
      end
      if (pop_pair) begin
        words_q <= words_q + TwoWords;
      end else if (pop_word) begin
        words_q <= words_q + 1'b1;
      end
    end
  end

  assign word_we = {pop_pair, pop_word};
  assign word_index = words_q;
  assign word_data = acc_q[PairBits-1:0];
  assign done = active_q && flushing && (words_q == words_needed);

endmodule
