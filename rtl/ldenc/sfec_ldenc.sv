// LDPC encoder with rate matching, bit interleaving and the coded-bit writer.
module sfec_ldenc
  import sfec_pkg::*;
  import sfec_ldenc_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          sfec_enc_if.sink      enc,
          sfec_dma_wr_if.client coded_wr
);

  localparam int unsigned NumBanks = 2;

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_LOADED,
    BANK_CODED
  } bank_state_e;

  // BANK OWNERSHIP
  // A bank passes from the loader to the parity stage to the serializer and back, and a
  // linear buffer from the serializer to the output stage, each in block order.
  bank_state_e                bank_state_q  [NumBanks];
  enc_ctx_t                   bank_ctx_q    [NumBanks];
  logic                       load_ptr_q;
  logic                       code_ptr_q;
  logic                       ser_ptr_q;
  logic                       code_busy_q;
  logic                       ser_busy_q;
  logic        [NumBanks-1:0] linear_full_q;
  enc_ctx_t                   linear_ctx_q  [NumBanks];
  logic                       ser_linear_q;
  logic                       out_linear_q;
  logic                       out_busy_q;

  logic                       loaded;
  enc_ctx_t                   loaded_ctx;
  logic                       code_start;
  logic                       code_done;
  logic                       ser_start;
  logic                       ser_done;
  logic                       out_start;
  logic                       out_done;

  assign code_start = !code_busy_q && (bank_state_q[code_ptr_q] == BANK_LOADED);
  assign ser_start = !ser_busy_q && (bank_state_q[ser_ptr_q] == BANK_CODED) &&
      !linear_full_q[ser_linear_q];
  assign out_start = !out_busy_q && linear_full_q[out_linear_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) bank_state_q[bank] <= BANK_FREE;
      load_ptr_q <= 1'b0;
      code_ptr_q <= 1'b0;
      ser_ptr_q <= 1'b0;
      code_busy_q <= 1'b0;
      ser_busy_q <= 1'b0;
      linear_full_q <= '0;
      ser_linear_q <= 1'b0;
      out_linear_q <= 1'b0;
      out_busy_q <= 1'b0;
    end else begin
      if (loaded) begin
        bank_state_q[load_ptr_q] <= BANK_LOADED;
        load_ptr_q <= !load_ptr_q;
      end
      if (code_start) code_busy_q <= 1'b1;
      if (code_done) begin
        code_busy_q <= 1'b0;
        bank_state_q[code_ptr_q] <= BANK_CODED;
        code_ptr_q <= !code_ptr_q;
      end
      if (ser_start) ser_busy_q <= 1'b1;
      if (ser_done) begin
        ser_busy_q <= 1'b0;
        bank_state_q[ser_ptr_q] <= BANK_FREE;
        ser_ptr_q <= !ser_ptr_q;
        linear_full_q[ser_linear_q] <= 1'b1;
        ser_linear_q <= !ser_linear_q;
      end
      if (out_start) out_busy_q <= 1'b1;
      if (out_done) begin
        out_busy_q <= 1'b0;
        linear_full_q[out_linear_q] <= 1'b0;
        out_linear_q <= !out_linear_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (loaded) bank_ctx_q[load_ptr_q] <= loaded_ctx;
    if (ser_done) linear_ctx_q[ser_linear_q] <= bank_ctx_q[ser_ptr_q];
  end

  // LOADER
  logic                      load_we;
  logic [EncColumnWidth-1:0] load_column;
  logic [      NumLanes-1:0] load_data;

  sfec_ldenc_load u_load (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (enc.cmd_valid),
      .cmd_ready  (enc.cmd_ready),
      .cmd        (enc.cmd),
      .word_valid (enc.word_valid),
      .word_ready (enc.word_ready),
      .word       (enc.word),
      .word_last  (enc.word_last),
      .word_error (enc.word_error),
      .bank_free  (bank_state_q[load_ptr_q] == BANK_FREE),
      .bank_we    (load_we),
      .bank_column(load_column),
      .bank_data  (load_data),
      .loaded     (loaded),
      .loaded_ctx (loaded_ctx)
  );

  // PARITY
  logic                      code_en;
  logic                      code_we;
  logic [EncColumnWidth-1:0] code_column;
  logic [      NumLanes-1:0] code_wdata;
  logic [      NumLanes-1:0] code_rdata;

  sfec_ldenc_code u_code (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (code_start),
      .base_graph (bank_ctx_q[code_ptr_q].cmd.base_graph),
      .z          (bank_ctx_q[code_ptr_q].cmd.z),
      .z_set      (bank_ctx_q[code_ptr_q].cmd.z_set),
      .rows       (bank_ctx_q[code_ptr_q].cmd.rows),
      .done       (code_done),
      .bank_en    (code_en),
      .bank_we    (code_we),
      .bank_column(code_column),
      .bank_wdata (code_wdata),
      .bank_rdata (code_rdata)
  );

  // SERIALIZER
  logic                      ser_en;
  logic [EncColumnWidth-1:0] ser_column;
  logic [      NumLanes-1:0] ser_rdata;
  logic [               1:0] ser_we;
  logic [   LinearWidth-1:0] ser_index;
  logic [    2*WordBits-1:0] ser_word;

  sfec_ldenc_ser u_ser (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (ser_start),
      .ctx        (bank_ctx_q[ser_ptr_q]),
      .done       (ser_done),
      .bank_en    (ser_en),
      .bank_column(ser_column),
      .bank_rdata (ser_rdata),
      .word_we    (ser_we),
      .word_index (ser_index),
      .word_data  (ser_word)
  );

  // CODEWORD BANKS
  logic [NumLanes-1:0] bank_rdata[NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    localparam logic BankIndex = 1'(unsigned'(bank));
    logic                      en;
    logic                      we;
    logic [EncColumnWidth-1:0] column;
    logic [      NumLanes-1:0] wdata;
    logic [      NumLanes-1:0] wdata_q;

    always_comb begin
      if (code_busy_q && code_ptr_q == BankIndex) begin
        en = code_en;
        we = code_we;
        column = code_column;
        wdata = code_wdata;
      end else if (ser_busy_q && ser_ptr_q == BankIndex) begin
        en = ser_en;
        we = 1'b0;
        column = ser_column;
        wdata = '0;
      end else begin
        en = load_we && (load_ptr_q == BankIndex);
        we = 1'b1;
        column = load_column;
        wdata = load_data;
      end
    end

    // Write data is registered on the falling edge beside the tiles, as in the RAM groups,
    // so the half cycle covers their late clock at the hold check. The enable and column
    // keep the rising edge, because their selection leaves too little of a half cycle.
    always_ff @(negedge clk) begin
      wdata_q <= wdata;
    end

    sfec_ram_1p #(
        .Width(NumLanes),
        .Depth(EncColumns)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (column),
        .wdata(wdata_q),
        .rdata(bank_rdata[bank])
    );
  end

  assign code_rdata = bank_rdata[code_ptr_q];
  assign ser_rdata  = bank_rdata[ser_ptr_q];

  // LINEAR BUFFERS
  // Word w of a buffer sits in the even or odd memory by w[0], so any 64-bit window is two
  // reads in one cycle. Each memory holds both buffers, one above the other.
  typedef struct packed {
    logic                   enable;
    logic [HalfAddrWidth:0] address;
    logic [WordBits-1:0]    data;
  } linear_write_t;

  logic                            read_en;
  logic          [HalfAddrWidth:0] even_addr;
  logic          [HalfAddrWidth:0] odd_addr;
  logic          [   WordBits-1:0] even_data;
  logic          [   WordBits-1:0] odd_data;
  logic          [HalfAddrWidth:0] write_base;
  logic          [LinearWidth-1:0] next_index;

  linear_write_t                   even_write;
  linear_write_t                   odd_write;
  linear_write_t                   even_write_q;
  linear_write_t                   odd_write_q;

  // The serializer writes word ser_index and, with ser_we[1], the word after it, which
  // always sits in the other memory.
  assign write_base = ser_linear_q ? (HalfAddrWidth + 1)'(LinearHalfWords) : '0;
  assign next_index = ser_index + 1'b1;
  assign even_write.enable = ser_index[0] ? ser_we[1] : ser_we[0];
  assign odd_write.enable = ser_index[0] ? ser_we[0] : ser_we[1];
  assign even_write.address = write_base +
      (HalfAddrWidth + 1)'((ser_index[0] ? next_index : ser_index) >> 1);
  assign odd_write.address = write_base + (HalfAddrWidth + 1)'(ser_index >> 1);
  assign even_write.data = ser_index[0] ? ser_word[2*WordBits-1-:WordBits] : ser_word[WordBits-1:0];
  assign odd_write.data = ser_index[0] ? ser_word[WordBits-1:0] : ser_word[2*WordBits-1-:WordBits];

  // WRITE REGISTER
  // The serializer decides its writes from the packer state in the same cycle, too late for
  // the falling-edge registers of the groups, so every write is held here for a cycle. The
  // output stage reads a buffer no earlier than three cycles after its last write.
  always_ff @(posedge clk) begin
    even_write_q <= even_write;
    odd_write_q  <= odd_write;
    if (!rst_n) begin
      even_write_q.enable <= 1'b0;
      odd_write_q.enable  <= 1'b0;
    end
  end

  // One group of four tiles per memory, its inputs registered beside the tiles
  sfec_ram_1r1w_grouped #(
      .Width     (WordBits),
      .Depth     (2 * LinearHalfWords),
      .GroupWidth(WordBits)
  ) u_even (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (even_write_q.enable),
      .waddr(even_write_q.address),
      .wdata(even_write_q.data),
      .re   (read_en),
      .raddr(even_addr),
      .rdata(even_data)
  );

  sfec_ram_1r1w_grouped #(
      .Width     (WordBits),
      .Depth     (2 * LinearHalfWords),
      .GroupWidth(WordBits)
  ) u_odd (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (odd_write_q.enable),
      .waddr(odd_write_q.address),
      .wdata(odd_write_q.data),
      .re   (read_en),
      .raddr(odd_addr),
      .rdata(odd_data)
  );

  // OUTPUT
  logic       beat_valid;
  logic       beat_ready;
  beat_t      beat_data;
  strb_t      beat_strb;
  beat_addr_t beat_addr;
  logic       beat_job_last;
  logic       beat_abort;

  sfec_ldenc_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (out_start),
      .ctx          (linear_ctx_q[out_linear_q]),
      .buffer_select(out_linear_q),
      .done         (out_done),
      .read_en      (read_en),
      .even_addr    (even_addr),
      .odd_addr     (odd_addr),
      .even_data    (even_data),
      .odd_data     (odd_data),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat_data    (beat_data),
      .beat_strb    (beat_strb),
      .beat_addr    (beat_addr),
      .beat_job_last(beat_job_last),
      .beat_abort   (beat_abort)
  );

  sfec_ldenc_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat_data    (beat_data),
      .beat_strb    (beat_strb),
      .beat_addr    (beat_addr),
      .beat_job_last(beat_job_last),
      .beat_abort   (beat_abort),
      .coded_wr     (coded_wr),
      .done_valid   (enc.done_valid),
      .done_ready   (enc.done_ready),
      .done_error   (enc.done_error)
  );

endmodule
