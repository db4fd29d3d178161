// Encoder intake with the block set-up arithmetic and column packing of the systematic bits.
module sfec_ldenc_load
  import sfec_pkg::*;
  import sfec_ldenc_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // BLOCKS
    input  logic                          cmd_valid,
    output logic                          cmd_ready,
    input  enc_cmd_t                      cmd,
    input  logic                          word_valid,
    output logic                          word_ready,
    input  logic     [      WordBits-1:0] word,
    input  logic                          word_last,
    input  logic                          word_error,
    // BANK
    input  logic                          bank_free,
    output logic                          bank_we,
    output logic     [EncColumnWidth-1:0] bank_column,
    output logic     [      NumLanes-1:0] bank_data,
    output logic                          loaded,       // the block is in the bank
    output enc_ctx_t                      loaded_ctx
);

  localparam int unsigned NumWidth = 24;
  localparam int unsigned DenWidth = 15;
  localparam int unsigned ColumnNumWidth = NcbWidth;
  localparam int unsigned AccWidth = NumLanes + WordBits;
  localparam int unsigned FillWidth = $clog2(AccWidth + 1);
  localparam logic [EncColumnWidth-1:0] PunctureColumns = 2;
  localparam logic [CodedBitsWidth:0] TailBits = (CodedBitsWidth + 1)'(WordBits);

  typedef enum logic [2:0] {
    COLUMN_IDLE,
    COLUMN_FILL,
    COLUMN_END,
    COLUMN_START,
    COLUMN_DONE
  } column_state_e;

  typedef enum logic [2:0] {
    ROW_IDLE,
    ROW_LENGTH,
    ROW_STEP,
    ROW_SHARE,
    ROW_OFFSET,
    ROW_DONE
  } row_state_e;

  // INTAKE
  enc_ctx_t ctx_q;
  logic     busy_q;
  logic     take;

  assign cmd_ready = !busy_q && bank_free;
  assign take = cmd_valid && cmd_ready;

  // BLOCK SIZES
  logic [          ZWidth:0] z_double;
  logic [        KWidth-1:0] k_size;
  logic [EncColumnWidth-1:0] info_columns;

  assign z_double = {ctx_q.cmd.z, 1'b0};
  assign info_columns = ctx_q.cmd.base_graph ? EncColumnWidth'(Bg2InfoColumns) :
      EncColumnWidth'(Bg1InfoColumns);
  assign k_size = KWidth'(info_columns) * KWidth'(ctx_q.cmd.z);

  // SET-UP DIVISIONS
  // Column and filler facts are the same for every block of a TB and are kept from the first
  // block. Only E / Qm and its offset change with E. The column facts have a divider of
  // their own, so a first block is set up in about 80 cycles.
  column_state_e                      column_setup_q;
  row_state_e                         row_setup_q;
  logic                               column_start;
  logic                               column_ready;
  logic          [ColumnNumWidth-1:0] column_numerator;
  logic                               column_done;
  // Quotients are column numbers below 68
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [ColumnNumWidth-1:0] column_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [        ZWidth-1:0] column_remainder;
  logic                               column_busy_q;
  logic                               row_start;
  logic                               row_ready;
  logic          [      NumWidth-1:0] row_numerator;
  logic          [      DenWidth-1:0] row_denominator;
  logic                               row_done;
  logic          [      NumWidth-1:0] row_quotient;
  logic          [      DenWidth-1:0] row_remainder;
  logic                               row_busy_q;
  logic                               setup_done;

  sfec_divider #(
      .NumWidth(ColumnNumWidth),
      .DenWidth(ZWidth)
  ) u_column_divider (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (column_start),
      .ready      (column_ready),
      .numerator  (column_numerator),
      .denominator(ctx_q.cmd.z),
      .done       (column_done),
      .quotient   (column_quotient),
      .remainder  (column_remainder)
  );

  sfec_divider #(
      .NumWidth(NumWidth),
      .DenWidth(DenWidth)
  ) u_row_divider (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (row_start),
      .ready      (row_ready),
      .numerator  (row_numerator),
      .denominator(row_denominator),
      .done       (row_done),
      .quotient   (row_quotient),
      .remainder  (row_remainder)
  );

  always_comb begin
    case (column_setup_q)
      COLUMN_FILL: column_numerator = ColumnNumWidth'(ctx_q.cmd.k_prime);
      COLUMN_END: column_numerator = ctx_q.cmd.ncb + ColumnNumWidth'(z_double) - 1'b1;
      COLUMN_START: column_numerator = ctx_q.cmd.k0;
      COLUMN_IDLE, COLUMN_DONE: column_numerator = '0;
      default: column_numerator = '0;
    endcase
  end

  always_comb begin
    case (row_setup_q)
      ROW_STEP: begin
        row_numerator   = NumWidth'(WordBits);
        row_denominator = ctx_q.length;
      end
      ROW_SHARE: begin
        row_numerator   = ctx_q.cmd.e;
        row_denominator = DenWidth'(ctx_q.cmd.qm);
      end
      ROW_OFFSET: begin
        row_numerator   = ctx_q.row_bits;
        row_denominator = ctx_q.length;
      end
      ROW_IDLE, ROW_LENGTH, ROW_DONE: begin
        row_numerator   = '0;
        row_denominator = '0;
      end
      default: begin
        row_numerator   = '0;
        row_denominator = '0;
      end
    endcase
  end

  assign column_start = column_ready && !column_busy_q && (column_setup_q != COLUMN_IDLE) &&
      (column_setup_q != COLUMN_DONE);
  assign row_start = row_ready && !row_busy_q && (row_setup_q != ROW_IDLE) && (row_setup_q != ROW_LENGTH) &&
      (row_setup_q != ROW_DONE);
  assign setup_done = (column_setup_q == COLUMN_DONE) && (row_setup_q == ROW_DONE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_setup_q <= COLUMN_IDLE;
      row_setup_q <= ROW_IDLE;
      column_busy_q <= 1'b0;
      row_busy_q <= 1'b0;
    end else begin
      if (column_start) column_busy_q <= 1'b1;
      if (column_done) column_busy_q <= 1'b0;
      if (row_start) row_busy_q <= 1'b1;
      if (row_done) row_busy_q <= 1'b0;
      case (column_setup_q)
        COLUMN_IDLE: begin
          if (take) column_setup_q <= cmd.first ? COLUMN_FILL : COLUMN_DONE;
        end
        COLUMN_FILL: if (column_done) column_setup_q <= COLUMN_END;
        COLUMN_END: if (column_done) column_setup_q <= COLUMN_START;
        COLUMN_START: if (column_done) column_setup_q <= COLUMN_DONE;
        COLUMN_DONE: if (loaded) column_setup_q <= COLUMN_IDLE;
        default: column_setup_q <= COLUMN_IDLE;
      endcase
      case (row_setup_q)
        ROW_IDLE: begin
          if (take) row_setup_q <= cmd.first ? ROW_LENGTH : ROW_SHARE;
        end
        ROW_LENGTH: row_setup_q <= ROW_STEP;
        ROW_STEP: if (row_done) row_setup_q <= ROW_SHARE;
        ROW_SHARE: if (row_done) row_setup_q <= ROW_OFFSET;
        ROW_OFFSET: if (row_done) row_setup_q <= ROW_DONE;
        ROW_DONE: if (loaded) row_setup_q <= ROW_IDLE;
        default: row_setup_q <= ROW_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (row_setup_q == ROW_LENGTH) begin
      ctx_q.length <= ctx_q.cmd.ncb - NcbWidth'(k_size - ctx_q.cmd.k_prime);
    end
    if (column_done) begin
      case (column_setup_q)
        COLUMN_FILL: begin
          ctx_q.fill_column <= EncColumnWidth'(column_quotient);
          ctx_q.fill_lanes  <= column_remainder;
        end
        COLUMN_END: begin
          ctx_q.end_column <= EncColumnWidth'(column_quotient);
          ctx_q.end_lanes  <= (ZWidth + 1)'(column_remainder) + 1'b1;
        end
        COLUMN_START: ctx_q.start_column <= EncColumnWidth'(column_quotient) + PunctureColumns;
        COLUMN_IDLE, COLUMN_DONE: ;
        default: ;
      endcase
    end
    if (row_done) begin
      case (row_setup_q)
        ROW_STEP: ctx_q.word_step <= row_remainder;
        ROW_SHARE: ctx_q.row_bits <= row_quotient;
        ROW_OFFSET: ctx_q.row_offset <= row_remainder;
        ROW_IDLE, ROW_LENGTH, ROW_DONE: ;
        default: ;
      endcase
    end
    if (row_setup_q == ROW_OFFSET) begin
      ctx_q.emit_bits <= ((ctx_q.cmd.e < CodedBitsWidth'(ctx_q.length)) ?
          (CodedBitsWidth + 1)'(ctx_q.cmd.e) : (CodedBitsWidth + 1)'(ctx_q.length)) + TailBits;
    end
  end

  // COLUMN PACKING
  // The accumulator is LSB first: bit 0 is the oldest bit and becomes lane 0 of a column.
  logic [      AccWidth-1:0] acc_q;
  logic [     FillWidth-1:0] fill_q;
  logic [EncColumnWidth-1:0] column_q;
  logic                      words_done_q;
  logic [      NumLanes-1:0] lane_mask_q;
  logic                      column_out;
  logic                      word_take;
  logic [     FillWidth-1:0] fill_after;
  logic [      WordBits-1:0] reversed;
  logic                      columns_done;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < WordBits; bit_index++) begin
      reversed[bit_index] = word[WordBits-1-bit_index];
    end
  end

  assign columns_done = (column_q == info_columns);
  assign column_out = busy_q && !columns_done && ((fill_q >= ctx_q.cmd.z) || words_done_q);
  assign fill_after = column_out ? ((fill_q >= ctx_q.cmd.z) ? fill_q - ctx_q.cmd.z : '0) : fill_q;
  // Padding past the last column is taken and dropped
  assign word_take = busy_q && !words_done_q && word_valid &&
      (columns_done || (fill_after <= FillWidth'(NumLanes)));
  assign word_ready = word_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (take) begin
      busy_q <= 1'b1;
    end else if (loaded) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      ctx_q.cmd    <= cmd;
      ctx_q.abort  <= 1'b0;
      acc_q        <= '0;
      fill_q       <= '0;
      column_q     <= '0;
      words_done_q <= 1'b0;
      lane_mask_q  <= ~(NumLanes'('1) << cmd.z);
    end else begin
      if (column_out || word_take) begin
        acc_q <= (column_out ? (acc_q >> ctx_q.cmd.z) : acc_q) |
            (word_take ? (AccWidth'(reversed) << fill_after) : '0);
        fill_q <= fill_after + (word_take ? FillWidth'(WordBits) : '0);
      end
      if (column_out) column_q <= column_q + 1'b1;
      if (word_take) begin
        words_done_q <= word_last;
        ctx_q.abort  <= ctx_q.abort || word_error;
      end
    end
  end

  assign bank_we = column_out;
  assign bank_column = column_q;
  assign bank_data = acc_q[NumLanes-1:0] & lane_mask_q;

  // HANDOFF
  assign loaded = busy_q && columns_done && words_done_q && setup_done;

  assign loaded_ctx = ctx_q;

endmodule
