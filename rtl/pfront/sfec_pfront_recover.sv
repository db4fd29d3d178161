// Rate recovery of one polar segment into the codeword banks, and the stream to the list decoder.
module sfec_pfront_recover
  import sfec_pkg::*;
  import sfec_tables_pkg::*;
  import sfec_polar_pkg::*;
  import sfec_pfront_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // TRIANGULAR INTERLEAVER SET-UP
    input logic setup_start,
    input polar_e_t setup_e,
    output logic setup_ready,
    // SEGMENT
    input logic start,
    input logic [PolarLog2NWidth-1:0] log2_n,
    input polar_mode_e mode,
    input polar_e_t e,
    input logic [BeatBytesLog2-1:0] first_byte,
    input logic read_error,
    input polar_cw_t cw,
    input polar_kind_e [PolarMaxN-1:0] kind,
    output logic idle,
    output logic gathered,  // the store is free
    // STORE
    output logic store_read,
    output store_addr_t store_addr,
    input store_word_t store_data,
    // SEGMENT RECORDS
    output logic record_valid,
    input logic record_ready,
    output pfront_segment_t record,
    // CODEWORD STREAM
    output logic in_valid,
    input logic in_ready,
    output polar_cw_t in_cw,
    output logic [PolarBeatPositions-1:0][LlrWidth-1:0] in_llr,
    output polar_kind_e [PolarBeatPositions-1:0] in_kind,
    output logic in_last
);

  localparam int unsigned SumWidth = 16;
  localparam int unsigned ColumnAddrWidth = $clog2(ColumnTableDepth);

  typedef logic [SumWidth-1:0] sum_t;

  // TRIANGULAR INTERLEAVER SET-UP
  // T is the smallest value with T(T+1)/2 >= E. Rows below r are full and row r holds q
  // entries, so column j holds min(T - j, r) + (j < q) bits and starts at the sum of the
  // columns before it. Each step takes one cycle, at most 3T cycles in all.
  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_SIZE,
    SETUP_ROWS,
    SETUP_COLUMNS,
    SETUP_READY
  } setup_state_e;

  setup_state_e setup_state_q;
  polar_e_t     setup_e_q;
  triangle_t    size_q;  // T
  sum_t         triangle_q;  // T(T+1)/2 while searching
  triangle_t    full_rows_q;  // r
  sum_t         row_sum_q;
  triangle_t    partial_q;  // q
  triangle_t    column_q;
  sum_t         column_start_q;
  triangle_t    column_length;
  triangle_t    column_room;
  triangle_t    row_length;
  logic         table_write;

  logic         row_fits;

  assign row_length = size_q - full_rows_q;
  assign row_fits = (full_rows_q != size_q)
      && (row_sum_q + sum_t'(row_length) <= sum_t'(setup_e_q));
  assign column_room = size_q - column_q;
  assign column_length = ((column_room < full_rows_q) ? column_room : full_rows_q)
      + triangle_t'(column_q < partial_q);
  assign table_write = (setup_state_q == SETUP_COLUMNS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_state_q <= SETUP_IDLE;
    end else begin
      case (setup_state_q)
        SETUP_SIZE: begin
          if (triangle_q >= sum_t'(setup_e_q)) setup_state_q <= SETUP_ROWS;
        end
        SETUP_ROWS: begin
          if (!row_fits) setup_state_q <= SETUP_COLUMNS;
        end
        SETUP_COLUMNS: begin
          if (column_q == size_q - 1'b1) setup_state_q <= SETUP_READY;
        end
        SETUP_IDLE, SETUP_READY: ;
        default: ;
      endcase
      if (setup_start) setup_state_q <= SETUP_SIZE;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_start) begin
      setup_e_q      <= setup_e;
      size_q         <= triangle_t'(1);
      triangle_q     <= sum_t'(1);
      full_rows_q    <= '0;
      row_sum_q      <= '0;
      column_q       <= '0;
      column_start_q <= '0;
    end else begin
      case (setup_state_q)
        SETUP_SIZE: begin
          if (triangle_q < sum_t'(setup_e_q)) begin
            size_q     <= size_q + 1'b1;
            triangle_q <= triangle_q + sum_t'(size_q) + 1'b1;
          end
        end
        SETUP_ROWS: begin
          if (row_fits) begin
            row_sum_q   <= row_sum_q + sum_t'(row_length);
            full_rows_q <= full_rows_q + 1'b1;
          end else begin
            partial_q <= triangle_t'(sum_t'(setup_e_q) - row_sum_q);
          end
        end
        SETUP_COLUMNS: begin
          column_q       <= column_q + 1'b1;
          column_start_q <= column_start_q + sum_t'(column_length);
        end
        SETUP_IDLE, SETUP_READY: ;
        default: ;
      endcase
    end
  end

  assign setup_ready = (setup_state_q == SETUP_READY);

  // COLUMN START TABLE
  logic                           table_read;
  logic     [ColumnAddrWidth-1:0] table_read_addr;
  polar_e_t                       table_data;

  sfec_ram_1r1w #(
      .Width(PolarEWidth),
      .Depth(ColumnTableDepth)
  ) u_columns (
      .clk  (clk),
      .we   (table_write),
      .waddr(ColumnAddrWidth'(column_q)),
      .wdata(polar_e_t'(column_start_q)),
      .re   (table_read),
      .raddr(table_read_addr),
      .rdata(table_data)
  );

  // SEGMENT SEQUENCE
  typedef enum logic [2:0] {
    SEGMENT_IDLE,
    SEGMENT_FILL,
    SEGMENT_WALK,
    SEGMENT_DRAIN,
    SEGMENT_RECORD,
    SEGMENT_STREAM
  } segment_state_e;

  segment_state_e                       state_q;
  logic           [PolarLog2NWidth-1:0] log2_n_q;
  polar_mode_e                          mode_q;
  polar_e_t                             e_q;
  logic           [  BeatBytesLog2-1:0] first_byte_q;
  logic                                 read_error_q;
  polar_cw_t                            cw_q;
  logic           [   BankRowWidth-1:0] last_row;
  logic           [   BankRowWidth-1:0] fill_row_q;
  logic                                 walk_last;
  logic                                 pipe_busy;
  logic                                 stream_done;

  assign last_row = {BankRowWidth{1'b1}} >> (PolarLog2NWidth'(PolarMaxLog2N) - log2_n_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SEGMENT_IDLE;
    end else begin
      case (state_q)
        SEGMENT_IDLE: begin
          if (start) state_q <= SEGMENT_FILL;
        end
        SEGMENT_FILL: begin
          if (fill_row_q == last_row) state_q <= SEGMENT_WALK;
        end
        SEGMENT_WALK: begin
          if (walk_last) state_q <= SEGMENT_DRAIN;
        end
        SEGMENT_DRAIN: begin
          if (!pipe_busy) state_q <= SEGMENT_RECORD;
        end
        SEGMENT_RECORD: begin
          if (record_ready) state_q <= SEGMENT_STREAM;
        end
        SEGMENT_STREAM: begin
          if (stream_done) state_q <= SEGMENT_IDLE;
        end
        default: state_q <= SEGMENT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start && (state_q == SEGMENT_IDLE)) begin
      log2_n_q     <= log2_n;
      mode_q       <= mode;
      e_q          <= e;
      first_byte_q <= first_byte;
      read_error_q <= read_error;
      cw_q         <= cw;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SEGMENT_IDLE) begin
      fill_row_q <= '0;
    end else if (state_q == SEGMENT_FILL) begin
      fill_row_q <= fill_row_q + 1'b1;
    end
  end

  assign idle     = (state_q == SEGMENT_IDLE);
  assign gathered = (state_q == SEGMENT_DRAIN) && !pipe_busy;

  // WALK
  // Rate-matching index k runs in increasing order along the rows of the triangle. Its
  // channel index is the start of column j plus the row i.
  triangle_t row_q;
  triangle_t column_index_q;
  polar_e_t  k_q;
  logic      row_end;

  assign row_end   = (column_index_q == size_q - row_q - 1'b1);
  assign walk_last = (state_q == SEGMENT_WALK) && (k_q == e_q - 1'b1);

  always_ff @(posedge clk) begin
    if (state_q == SEGMENT_FILL) begin
      row_q          <= '0;
      column_index_q <= '0;
      k_q            <= '0;
    end else if (state_q == SEGMENT_WALK) begin
      k_q <= k_q + 1'b1;
      if (row_end) begin
        row_q          <= row_q + 1'b1;
        column_index_q <= '0;
      end else begin
        column_index_q <= column_index_q + 1'b1;
      end
    end
  end

  assign table_read = (state_q == SEGMENT_WALK);
  assign table_read_addr = ColumnAddrWidth'(column_index_q);

  // Stage 1: channel index from the column start
  logic      valid1_q;
  triangle_t row1_q;
  polar_e_t  k1_q;
  sum_t      channel_byte;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= (state_q == SEGMENT_WALK);
    end
  end

  always_ff @(posedge clk) begin
    row1_q <= row_q;
    k1_q   <= k_q;
  end

  assign channel_byte = sum_t'(table_data) + sum_t'(row1_q) + sum_t'(first_byte_q);
  assign store_read   = valid1_q;
  assign store_addr   = StoreAddrWidth'(channel_byte >> BeatBytesLog2);

  // Stage 2: LLR from the stored beat, circular-buffer position of k
  logic                         valid2_q;
  logic     [BeatBytesLog2-1:0] lane2_q;
  polar_e_t                     k2_q;
  polar_e_t                     size_e;

  assign size_e = polar_e_t'(1) << log2_n_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk) begin
    lane2_q <= channel_byte[BeatBytesLog2-1:0];
    k2_q    <= k1_q;
  end

  logic         valid3_q;
  llr_t         llr3_q;
  polar_index_t position3_q;
  logic         first3_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk) begin
    llr3_q   <= $signed(store_data[lane2_q]);
    first3_q <= (k2_q < size_e);
    case (mode_q)
      POLAR_REPEAT:   position3_q <= polar_index_t'(k2_q & (size_e - 1'b1));
      POLAR_PUNCTURE: position3_q <= polar_index_t'(k2_q + size_e - e_q);
      POLAR_SHORTEN:  position3_q <= polar_index_t'(k2_q);
      default:        position3_q <= polar_index_t'(k2_q);
    endcase
  end

  // Stage 3: codeword bit of the position, bank read for a repetition
  logic         valid4_q;
  llr_t         llr4_q;
  polar_index_t bit4_q;
  logic         first4_q;
  polar_index_t bit3;

  assign bit3 = subblock_forward(position3_q, log2_n_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk) begin
    llr4_q   <= llr3_q;
    bit4_q   <= bit3;
    first4_q <= first3_q;
  end

  // Stage 4: saturating add and write. A position is hit again only N >= 32 indices later,
  // well after its write.
  llr_t bank_old;
  llr_t sum4;

  always_comb begin
    logic signed [LlrWidth:0] wide;
    wide = $signed({llr4_q[LlrWidth-1], llr4_q}) + $signed({bank_old[LlrWidth-1], bank_old});
    if (first4_q) begin
      sum4 = llr4_q;
    end else if (wide > $signed((LlrWidth + 1)'(LlrMax))) begin
      sum4 = llr_t'(LlrMax);
    end else if (wide < $signed(-(LlrWidth + 1)'(LlrMax))) begin
      sum4 = llr_t'(-LlrMax);
    end else begin
      sum4 = llr_t'(wide);
    end
  end

  assign pipe_busy = valid1_q || valid2_q || valid3_q || valid4_q;

  // CODEWORD BANKS
  // Bank b row r holds codeword bit 32r + b. Punctured and repetition buffers start at 0,
  // shortened ones at +31, so positions without an LLR keep their fill value.
  logic                    stream_read;
  logic [BankRowWidth-1:0] stream_row_q;
  logic [BankRowWidth-1:0] out_row_q;
  logic                    out_valid_q;
  llr_t                    fill_value;
  logic [    LlrWidth-1:0] bank_data    [Banks];

  assign fill_value = (mode_q == POLAR_SHORTEN) ? llr_t'(LlrMax) : llr_t'(0);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic                    write;
    logic                    read;
    logic [BankRowWidth-1:0] write_row;
    logic [BankRowWidth-1:0] read_row;
    logic [    LlrWidth-1:0] write_data;

    assign write = (state_q == SEGMENT_FILL)
        || (valid4_q && (bit4_q[BanksLog2-1:0] == BanksLog2'(unsigned'(bank))));
    assign write_row = (state_q == SEGMENT_FILL) ? fill_row_q : bit4_q[PolarIndexWidth-1:BanksLog2];
    assign write_data = $unsigned((state_q == SEGMENT_FILL) ? fill_value : sum4);
    assign read = stream_read || (valid3_q && (bit3[BanksLog2-1:0] == BanksLog2'(unsigned'(bank))));
    assign read_row = stream_read ? stream_row_q : bit3[PolarIndexWidth-1:BanksLog2];

    sfec_ram_1r1w #(
        .Width(LlrWidth),
        .Depth(BankRows)
    ) u_bank (
        .clk  (clk),
        .we   (write),
        .waddr(write_row),
        .wdata(write_data),
        .re   (read),
        .raddr(read_row),
        .rdata(bank_data[bank])
    );
  end

  assign bank_old = $signed(bank_data[bit4_q[BanksLog2-1:0]]);

  // STREAM
  // A row is read only when the beat before it has been taken, so the bank outputs hold.
  logic stream_left_q;

  assign stream_read = (state_q == SEGMENT_STREAM) && stream_left_q && (!out_valid_q || in_ready);
  assign stream_done = (state_q == SEGMENT_STREAM) && !stream_left_q && out_valid_q && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (stream_read) begin
      out_valid_q <= 1'b1;
    end else if (in_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SEGMENT_RECORD) begin
      stream_row_q  <= '0;
      stream_left_q <= 1'b1;
    end else if (stream_read) begin
      stream_row_q  <= stream_row_q + 1'b1;
      out_row_q     <= stream_row_q;
      stream_left_q <= (stream_row_q != last_row);
    end
  end

  assign in_valid = out_valid_q;
  assign in_cw    = cw_q;
  assign in_last  = (out_row_q == last_row);

  always_comb begin
    for (int unsigned lane = 0; lane < PolarBeatPositions; lane++) begin
      in_llr[lane]  = bank_data[lane];
      in_kind[lane] = kind[{out_row_q, BanksLog2'(lane)}];
    end
  end

  // SEGMENT RECORD
  assign record_valid      = (state_q == SEGMENT_RECORD);
  assign record.read_error = read_error_q;
  assign record.log2_n     = log2_n_q;

endmodule
