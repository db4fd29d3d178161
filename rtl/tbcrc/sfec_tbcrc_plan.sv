// Decode descriptor intake, parameter checks and segmentation arithmetic of one TB.
module sfec_tbcrc_plan
  import sfec_pkg::*;
  import sfec_tables_pkg::*;
  import sfec_tbcrc_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input  logic                               clk,
    input  logic                               rst_n,
           sfec_desc_if.sink                   desc,
    // TB TABLE
    input  logic                               alloc_ready,
    input  job_tag_t                           alloc_job,
    output logic                               alloc_valid,
    output logic             [CookieWidth-1:0] alloc_cookie,
    output ring_index_t                        alloc_index,
    output logic                               alloc_fetch_error,
    output logic                               record_valid,
    output job_tag_t                           record_job,
    output logic                               record_reject,
    output tb_job_t                            record_info,
    output logic             [  SpanWidth-1:0] record_span,
    // COMMAND EMITTER
    output logic                               plan_valid,
    input  logic                               plan_ready,
    output tb_plan_t                           plan
);

  // CONSTANTS
  localparam int unsigned NumWidth = 24;
  localparam int unsigned DenWidth = 15;
  localparam int unsigned DivStepBits = 4;
  localparam int unsigned ReachWidth = 26;
  localparam int unsigned RegionWidth = 17;
  localparam int unsigned StrideWidth = 9;
  localparam int unsigned StartWidth = 6;
  localparam int unsigned CountWidth = 9;
  localparam logic [TbsWidth-1:0] TbsMin = 24;
  localparam logic [TbsWidth-1:0] Crc24Bits = 24;
  localparam logic [TbsWidth-1:0] Crc16Bits = 16;
  localparam logic [TbsWidth-1:0] Bg2Cols10Above = 640;
  localparam logic [TbsWidth-1:0] Bg2Cols9Above = 560;
  localparam logic [TbsWidth-1:0] Bg2Cols8Above = 192;
  localparam logic [KWidth-1:0] CbCrcBits = 24;
  localparam logic [DenWidth-1:0] CbCrcDivisor = 24;
  localparam logic [CbIndexWidth-1:0] OneBlock = 1;
  localparam logic [NcbWidth+2:0] BeatRounding = 255;
  localparam logic [TbsWidth-1:0] TbsCrc16Max = TbsWidth'(3824);
  localparam logic [TbsWidth-1:0] Bg1BlockMax = TbsWidth'(8448);
  localparam logic [TbsWidth-1:0] Bg2BlockMax = TbsWidth'(3840);
  localparam logic [CountWidth-1:0] BlocksMax = CountWidth'(MaxCodeBlocks);
  localparam logic [IterWidth-1:0] IterLimit = IterWidth'(MaxIterations);
  localparam logic [RowWidth-1:0] RowsMin = RowWidth'(4);

  typedef enum logic [4:0] {
    PLAN_IDLE,
    PLAN_CHECK,
    PLAN_SEGMENT,
    PLAN_DIV_COUNT,
    PLAN_SPLIT,
    PLAN_DIV_SPLIT,
    PLAN_LIFT_COMPARE,
    PLAN_LIFT_SELECT,
    PLAN_SIZES,
    PLAN_DIV_NREF,
    PLAN_NCB,
    PLAN_SPAN_CHECK,
    PLAN_DIV_SYMBOLS,
    PLAN_SHARE_START,
    PLAN_DIV_SHARE,
    PLAN_SHARE,
    PLAN_LONG,
    PLAN_START,
    PLAN_DIV_START,
    PLAN_K0,
    PLAN_REACH,
    PLAN_REACH_SELECT,
    PLAN_REACH_CLAMP,
    PLAN_SPAN,
    PLAN_ROWS_START,
    PLAN_DIV_ROWS,
    PLAN_ROWS,
    PLAN_REGION,
    PLAN_REGION_END,
    PLAN_HANDOFF,
    PLAN_REJECT
  } plan_state_e;

  plan_state_e                         state_q;
  plan_state_e                         state_d;

  // DESCRIPTOR FIELDS
  // Reserved words of the descriptor are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  ldpc_dec_desc_t                      fields;
  /* verilator lint_on UNUSEDSIGNAL */
  job_tag_t                            job_q;
  logic           [      TbsWidth-1:0] tbs_q;
  logic                                base_graph_q;
  logic           [               3:0] qm_q;
  logic           [               2:0] layers_q;
  logic           [               1:0] rv_q;
  logic           [     IterWidth-1:0] max_iter_q;
  logic                                early_term_q;
  logic                                combine_q;
  logic                                writeback_q;
  logic                                lbrm_q;
  logic           [              31:0] coded_bits_q;
  logic           [              31:0] tbs_lbrm_q;
  logic           [              15:0] harq_span_q;
  addr_t                               llr_addr_q;
  addr_t                               out_addr_q;
  addr_t                               harq_addr_q;

  // DERIVED VALUES
  logic                                crc_long_q;
  logic           [      TbsWidth-1:0] b_q;
  logic           [               5:0] symbol_bits_q;  // NL * Qm
  logic           [      NumWidth-1:0] lbrm_numerator_q;
  logic                                lbrm_unlimited_q;
  info_columns_e                       info_columns_q;
  logic           [  CbIndexWidth-1:0] count_q;
  logic           [        KWidth-1:0] k_prime_q;
  logic           [        ZWidth-1:0] z_q;
  logic           [     ZSetWidth-1:0] z_set_q;
  logic           [        KWidth-1:0] k_q;
  logic           [      NcbWidth-1:0] n_q;
  logic           [        KWidth-1:0] filler_start_q;
  logic           [        KWidth-1:0] filler_end_q;
  logic           [        KWidth-1:0] filler_count_q;
  logic           [      NumWidth-1:0] nref_q;
  logic                                limited_q;
  logic           [      NcbWidth-1:0] ncb_q;
  logic           [      NumWidth-1:0] symbols_q;
  logic           [      NumWidth-1:0] share_q;
  logic           [  CbIndexWidth-1:0] extra_q;
  logic           [CodedBitsWidth-1:0] e_short_q;
  logic           [CodedBitsWidth-1:0] e_long_q;
  logic           [  CbIndexWidth-1:0] last_short_q;
  logic           [    StartWidth-1:0] start_factor_q;
  logic           [      NumWidth-1:0] start_numerator_q;
  logic           [      NcbWidth-1:0] k0_q;
  logic           [    ReachWidth-1:0] reach_plain_q;
  logic           [    ReachWidth-1:0] reach_after_q;
  logic                                k0_past_fill_q;
  logic                                k0_in_fill_q;
  logic           [    ReachWidth-1:0] reach_q;
  logic           [      NcbWidth-1:0] reach_clamped_q;
  logic           [      NcbWidth-1:0] span_q;
  logic           [   ColumnWidth-1:0] span_columns_q;
  logic           [      RowWidth-1:0] rows_q;
  logic           [   StrideWidth-1:0] stride_q;
  logic           [   RegionWidth-1:0] region_q;
  addr_t                               region_end_q;

  // DIVIDER
  logic                                div_request;
  logic                                div_start;
  logic                                div_ready;
  logic           [      NumWidth-1:0] div_numerator;
  logic           [      DenWidth-1:0] div_denominator;
  logic                                div_done;
  logic           [      NumWidth-1:0] div_quotient;
  logic           [      DenWidth-1:0] div_remainder;

  sfec_divider #(
      .NumWidth(NumWidth),
      .DenWidth(DenWidth),
      .StepBits(DivStepBits)
  ) u_divider (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .ready      (div_ready),
      .numerator  (div_numerator),
      .denominator(div_denominator),
      .done       (div_done),
      .quotient   (div_quotient),
      .remainder  (div_remainder)
  );

  // INTAKE
  logic accept;
  logic handoff;

  assign fields = ldpc_dec_desc_t'(desc.desc);
  assign desc.ready = (state_q == PLAN_IDLE) && alloc_ready;
  assign accept = desc.valid && desc.ready;

  assign alloc_valid = accept;
  assign alloc_cookie = desc.fetch_error ? '0 : fields.cookie;
  assign alloc_index = desc.index;
  assign alloc_fetch_error = desc.fetch_error;

  always_ff @(posedge clk) begin
    if (accept) begin
      job_q        <= alloc_job;
      tbs_q        <= fields.tbs;
      base_graph_q <= fields.base_graph;
      qm_q         <= fields.qm;
      layers_q     <= fields.layers;
      rv_q         <= fields.rv;
      max_iter_q   <= fields.max_iter;
      early_term_q <= fields.early_term;
      combine_q    <= fields.harq_combine;
      writeback_q  <= fields.harq_writeback;
      lbrm_q       <= fields.lbrm_enable;
      coded_bits_q <= fields.coded_bits;
      tbs_lbrm_q   <= fields.tbs_lbrm;
      harq_span_q  <= fields.harq_span;
      llr_addr_q   <= {fields.llr_addr_hi, fields.llr_addr_lo};
      out_addr_q   <= {fields.out_addr_hi, fields.out_addr_lo};
      harq_addr_q  <= {fields.harq_addr_hi, fields.harq_addr_lo};
    end
  end

  // FIELD CHECKS
  logic qm_legal;
  logic fields_bad;
  logic crc_long;

  assign qm_legal = (qm_q == 4'd1) || (qm_q == 4'd2) || (qm_q == 4'd4) || (qm_q == 4'd6) ||
      (qm_q == 4'd8);
  assign fields_bad = (tbs_q < TbsMin) || (tbs_q > TbsWidth'(TbsMax)) || (tbs_q[2:0] != 3'd0) ||
      !qm_legal || (layers_q == 3'd0) || (layers_q > 3'd4) || (max_iter_q == '0) ||
      (max_iter_q > IterLimit) || (coded_bits_q == 32'd0) ||
      (coded_bits_q[31:CodedBitsWidth] != '0) ||
      ((combine_q || writeback_q) && (harq_addr_q[BeatBytesLog2-1:0] != '0));
  assign crc_long = (tbs_q > TbsCrc16Max);

  always_ff @(posedge clk) begin
    if (state_q == PLAN_CHECK) begin
      crc_long_q <= crc_long;
      b_q <= tbs_q + (crc_long ? Crc24Bits : Crc16Bits);
      symbol_bits_q <= 6'(layers_q) * 6'(qm_q);
      lbrm_numerator_q <= NumWidth'(tbs_lbrm_q[21:0]) + NumWidth'({tbs_lbrm_q[21:0], 1'b0});
      lbrm_unlimited_q <= (tbs_lbrm_q[31:22] != '0);
    end
  end

  // SEGMENTATION
  logic [TbsWidth-1:0] block_max;
  logic                segmented;
  logic                count_too_big;
  logic                split_bad;

  assign block_max = base_graph_q ? Bg2BlockMax : Bg1BlockMax;
  assign segmented = (b_q > block_max);
  assign count_too_big = (div_quotient > NumWidth'(BlocksMax)) ||
      ((div_quotient == NumWidth'(BlocksMax)) && (div_remainder != '0));
  assign split_bad = (div_remainder != '0) || (div_quotient[2:0] != 3'd0);

  always_ff @(posedge clk) begin
    if (state_q == PLAN_SEGMENT) begin
      if (base_graph_q == 1'b0) begin
        info_columns_q <= INFO_COLUMNS_22;
      end else if (b_q > Bg2Cols10Above) begin
        info_columns_q <= INFO_COLUMNS_10;
      end else if (b_q > Bg2Cols9Above) begin
        info_columns_q <= INFO_COLUMNS_9;
      end else if (b_q > Bg2Cols8Above) begin
        info_columns_q <= INFO_COLUMNS_8;
      end else begin
        info_columns_q <= INFO_COLUMNS_6;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == PLAN_SEGMENT && !segmented) begin
      count_q   <= OneBlock;
      k_prime_q <= KWidth'(b_q);
    end else if (state_q == PLAN_DIV_COUNT && div_done) begin
      count_q <= CbIndexWidth'(div_quotient) + CbIndexWidth'(div_remainder != '0);
    end else if (state_q == PLAN_DIV_SPLIT && div_done) begin
      k_prime_q <= KWidth'(div_quotient) + CbCrcBits;
    end
  end

  // LIFTING SIZE
  sfec_tbcrc_lift u_lift (
      .clk         (clk),
      .compare     (state_q == PLAN_LIFT_COMPARE),
      .select      (state_q == PLAN_LIFT_SELECT),
      .info_columns(info_columns_q),
      .k_prime     (k_prime_q),
      .z           (z_q),
      .z_set       (z_set_q)
  );

  // BLOCK SIZES
  logic [KWidth-1:0] z_wide;
  logic [KWidth-1:0] k_size;

  assign z_wide = KWidth'(z_q);
  assign k_size = base_graph_q ? ((z_wide << 3) + (z_wide << 1)) :
      ((z_wide << 4) + (z_wide << 2) + (z_wide << 1));

  always_ff @(posedge clk) begin
    if (state_q == PLAN_SIZES) begin
      k_q <= k_size;
      n_q <= base_graph_q ? ((NcbWidth'(z_q) << 5) + (NcbWidth'(z_q) << 4) +
          (NcbWidth'(z_q) << 1)) : ((NcbWidth'(z_q) << 6) + (NcbWidth'(z_q) << 1));
      filler_start_q <= k_prime_q - (z_wide << 1);
      filler_end_q <= k_size - (z_wide << 1);
      filler_count_q <= k_size - k_prime_q;
    end
  end

  // ENGINE WIDTH
  // A build with fewer lanes than the largest Z rejects the sizes its engines cannot hold
  logic z_too_wide;

  if (Lanes < LiftingSize[NumLiftingSizes-1]) begin : g_z_limit
    assign z_too_wide = (z_q > ZWidth'(Lanes));
  end else begin : g_z_full
    assign z_too_wide = 1'b0;
  end

  // LIMITED BUFFER
  logic limited_check;

  assign limited_check = lbrm_q && !lbrm_unlimited_q;

  always_ff @(posedge clk) begin
    if (state_q == PLAN_DIV_NREF && div_done) begin
      nref_q <= div_quotient;
    end
    if (state_q == PLAN_NCB) begin
      limited_q <= limited_check && (nref_q < NumWidth'(n_q));
      ncb_q <= (limited_check && (nref_q < NumWidth'(n_q))) ? NcbWidth'(nref_q) : n_q;
    end
  end

  // CODED BITS PER BLOCK
  always_ff @(posedge clk) begin
    if (state_q == PLAN_DIV_SYMBOLS && div_done) begin
      symbols_q <= div_quotient;
    end
    if (state_q == PLAN_SHARE_START && count_q == OneBlock) begin
      share_q <= symbols_q;
      extra_q <= '0;
    end else if (state_q == PLAN_DIV_SHARE && div_done) begin
      share_q <= div_quotient;
      extra_q <= CbIndexWidth'(div_remainder);
    end
    if (state_q == PLAN_SHARE) begin
      e_short_q <= share_q * NumWidth'(symbol_bits_q);
      last_short_q <= count_q - 1'b1 - extra_q;
    end
    if (state_q == PLAN_LONG) begin
      e_long_q <= e_short_q + CodedBitsWidth'(symbol_bits_q);
    end
  end

  // CIRCULAR BUFFER START
  logic [StartWidth-1:0] start_point;

  assign start_point = base_graph_q ? Bg2RvStart[rv_q] : Bg1RvStart[rv_q];

  always_ff @(posedge clk) begin
    if (state_q == PLAN_LONG) begin
      start_factor_q <= start_point;
      start_numerator_q <= NumWidth'(start_point) * NumWidth'(ncb_q);
    end else if (state_q == PLAN_DIV_START && div_done) begin
      start_factor_q <= StartWidth'(div_quotient);
    end
    if (state_q == PLAN_K0) begin
      k0_q <= NcbWidth'(start_factor_q) * NcbWidth'(z_q);
    end
  end

  // HARQ SPAN
  logic [CodedBitsWidth-1:0] e_last;
  logic [ReachWidth-1:0] reach_skip;

  assign e_last = (extra_q != '0) ? e_long_q : e_short_q;
  assign reach_skip = reach_plain_q + ReachWidth'(filler_count_q);

  always_ff @(posedge clk) begin
    if (state_q == PLAN_REACH) begin
      reach_plain_q  <= ReachWidth'(k0_q) + ReachWidth'(e_last);
      reach_after_q  <= ReachWidth'(filler_end_q) + ReachWidth'(e_last);
      k0_past_fill_q <= (KWidth'(k0_q) >= filler_end_q) || (k0_q[NcbWidth-1:KWidth] != '0);
      k0_in_fill_q   <= (KWidth'(k0_q) >= filler_start_q) || (k0_q[NcbWidth-1:KWidth] != '0);
    end
    if (state_q == PLAN_REACH_SELECT) begin
      if (k0_past_fill_q) begin
        reach_q <= reach_plain_q;
      end else if (k0_in_fill_q) begin
        reach_q <= reach_after_q;
      end else if (reach_plain_q <= ReachWidth'(filler_start_q)) begin
        reach_q <= reach_plain_q;
      end else begin
        reach_q <= reach_skip;
      end
    end
    if (state_q == PLAN_REACH_CLAMP) begin
      reach_clamped_q <= (reach_q > ReachWidth'(ncb_q)) ? ncb_q : NcbWidth'(reach_q);
    end
    if (state_q == PLAN_SPAN) begin
      span_q <= (combine_q && (NcbWidth'(harq_span_q) > reach_clamped_q)) ?
          NcbWidth'(harq_span_q) : reach_clamped_q;
    end
  end

  // ROWS AND HARQ REGION
  logic [7:0] rows_total;
  logic [7:0] rows_info;
  logic [7:0] rows_max;
  logic [NcbWidth+2:0] ncb_triple;

  assign rows_total = 8'(span_columns_q) + 8'd2;
  assign rows_info  = base_graph_q ? 8'(Bg2InfoColumns) : 8'(Bg1InfoColumns);
  assign rows_max   = base_graph_q ? 8'(Bg2Rows) : 8'(Bg1Rows);
  assign ncb_triple = (NcbWidth + 3)'(ncb_q) + (NcbWidth + 3)'({ncb_q, 1'b0}) + BeatRounding;

  always_ff @(posedge clk) begin
    if (state_q == PLAN_DIV_ROWS && div_done) begin
      span_columns_q <= ColumnWidth'(div_quotient) + ColumnWidth'(div_remainder != '0);
    end
    if (state_q == PLAN_ROWS) begin
      if (rows_total < rows_info + 8'(RowsMin)) begin
        rows_q <= RowsMin;
      end else if (rows_total - rows_info > rows_max) begin
        rows_q <= RowWidth'(rows_max);
      end else begin
        rows_q <= RowWidth'(rows_total - rows_info);
      end
      stride_q <= StrideWidth'(ncb_triple >> 8);
    end
    if (state_q == PLAN_REGION) begin
      region_q <= RegionWidth'(count_q) * RegionWidth'(stride_q);
    end
    if (state_q == PLAN_REGION_END) begin
      region_end_q <= harq_addr_q + (addr_t'(region_q) << BeatBytesLog2);
    end
  end

  // DIVIDER REQUESTS
  always_comb begin
    div_request = 1'b0;
    div_numerator = '0;
    div_denominator = '0;
    if (state_q == PLAN_SEGMENT) begin
      div_request = segmented;
      div_numerator = NumWidth'(b_q);
      div_denominator = DenWidth'(block_max) - CbCrcDivisor;
    end else if (state_q == PLAN_SPLIT) begin
      div_request = 1'b1;
      div_numerator = NumWidth'(b_q);
      div_denominator = DenWidth'(count_q);
    end else if (state_q == PLAN_SIZES) begin
      div_request = limited_check;
      div_numerator = lbrm_numerator_q;
      div_denominator = DenWidth'({count_q, 1'b0});
    end else if (state_q == PLAN_SPAN_CHECK) begin
      div_request = 1'b1;
      div_numerator = coded_bits_q[NumWidth-1:0];
      div_denominator = DenWidth'(symbol_bits_q);
    end else if (state_q == PLAN_SHARE_START) begin
      div_request = (count_q != OneBlock);
      div_numerator = symbols_q;
      div_denominator = DenWidth'(count_q);
    end else if (state_q == PLAN_START) begin
      div_request = limited_q && (start_factor_q != '0);
      div_numerator = start_numerator_q;
      div_denominator = n_q;
    end else if (state_q == PLAN_ROWS_START) begin
      div_request = 1'b1;
      div_numerator = NumWidth'(span_q);
      div_denominator = DenWidth'(z_q);
    end
  end

  assign div_start = div_request && div_ready;

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    if (div_request && !div_ready) begin
      state_d = state_q;
    end else begin
      case (state_q)
        PLAN_IDLE: begin
          if (accept && !desc.fetch_error) begin
            state_d = PLAN_CHECK;
          end
        end
        PLAN_CHECK: begin
          state_d = fields_bad ? PLAN_REJECT : PLAN_SEGMENT;
        end
        PLAN_SEGMENT: begin
          state_d = segmented ? PLAN_DIV_COUNT : PLAN_LIFT_COMPARE;
        end
        PLAN_DIV_COUNT: begin
          if (div_done) begin
            state_d = count_too_big ? PLAN_REJECT : PLAN_SPLIT;
          end
        end
        PLAN_SPLIT: begin
          state_d = PLAN_DIV_SPLIT;
        end
        PLAN_DIV_SPLIT: begin
          if (div_done) begin
            state_d = split_bad ? PLAN_REJECT : PLAN_LIFT_COMPARE;
          end
        end
        PLAN_LIFT_COMPARE: begin
          state_d = PLAN_LIFT_SELECT;
        end
        PLAN_LIFT_SELECT: begin
          state_d = PLAN_SIZES;
        end
        PLAN_SIZES: begin
          state_d = limited_check ? PLAN_DIV_NREF : PLAN_NCB;
        end
        PLAN_DIV_NREF: begin
          if (div_done) begin
            state_d = PLAN_NCB;
          end
        end
        PLAN_NCB: begin
          state_d = (z_too_wide || (limited_check && (nref_q <= NumWidth'(filler_end_q)))) ?
            PLAN_REJECT : PLAN_SPAN_CHECK;
        end
        PLAN_SPAN_CHECK: begin
          state_d = (combine_q && (harq_span_q > 16'(ncb_q))) ? PLAN_REJECT : PLAN_DIV_SYMBOLS;
        end
        PLAN_DIV_SYMBOLS: begin
          if (div_done) begin
            state_d = (div_remainder != '0) ? PLAN_REJECT : PLAN_SHARE_START;
          end
        end
        PLAN_SHARE_START: begin
          state_d = (count_q == OneBlock) ? PLAN_SHARE : PLAN_DIV_SHARE;
        end
        PLAN_DIV_SHARE: begin
          if (div_done) begin
            state_d = PLAN_SHARE;
          end
        end
        PLAN_SHARE: begin
          state_d = (share_q == '0) ? PLAN_REJECT : PLAN_LONG;
        end
        PLAN_LONG: begin
          state_d = PLAN_START;
        end
        PLAN_START: begin
          state_d = (limited_q && (start_factor_q != '0)) ? PLAN_DIV_START : PLAN_K0;
        end
        PLAN_DIV_START: begin
          if (div_done) begin
            state_d = PLAN_K0;
          end
        end
        PLAN_K0: begin
          state_d = PLAN_REACH;
        end
        PLAN_REACH: begin
          state_d = PLAN_REACH_SELECT;
        end
        PLAN_REACH_SELECT: begin
          state_d = PLAN_REACH_CLAMP;
        end
        PLAN_REACH_CLAMP: begin
          state_d = PLAN_SPAN;
        end
        PLAN_SPAN: begin
          state_d = PLAN_ROWS_START;
        end
        PLAN_ROWS_START: begin
          state_d = PLAN_DIV_ROWS;
        end
        PLAN_DIV_ROWS: begin
          if (div_done) begin
            state_d = PLAN_ROWS;
          end
        end
        PLAN_ROWS: begin
          state_d = PLAN_REGION;
        end
        PLAN_REGION: begin
          state_d = PLAN_REGION_END;
        end
        PLAN_REGION_END: begin
          state_d = PLAN_HANDOFF;
        end
        PLAN_HANDOFF: begin
          if (handoff) begin
            state_d = PLAN_IDLE;
          end
        end
        PLAN_REJECT: begin
          state_d = PLAN_IDLE;
        end
        default: begin
          state_d = PLAN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PLAN_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // HANDOFF
  assign plan_valid = (state_q == PLAN_HANDOFF);
  assign handoff = plan_valid && plan_ready;

  assign plan.job = job_q;
  assign plan.num_cb = count_q;
  assign plan.last_short = last_short_q;
  assign plan.base_graph = base_graph_q;
  assign plan.z = z_q;
  assign plan.z_set = z_set_q;
  assign plan.k_prime = k_prime_q;
  assign plan.k = k_q;
  assign plan.ncb = ncb_q;
  assign plan.k0 = k0_q;
  assign plan.e_short = e_short_q;
  assign plan.e_long = e_long_q;
  assign plan.qm = qm_q;
  assign plan.rows = rows_q;
  assign plan.max_iter = max_iter_q;
  assign plan.early_term = early_term_q;
  assign plan.crc_sel = (count_q != OneBlock) ? CRC_SEL_CB24B :
      (crc_long_q ? CRC_SEL_TB24A : CRC_SEL_TB16);
  assign plan.harq_combine = combine_q;
  assign plan.harq_writeback = writeback_q;
  assign plan.stored_span = combine_q ? NcbWidth'(harq_span_q) : '0;
  assign plan.new_span = span_q;
  assign plan.llr_addr = llr_addr_q;
  assign plan.harq_addr = harq_addr_q;
  assign plan.harq_region_end = region_end_q;
  assign plan.harq_stride_bytes = StrideBytesWidth'(stride_q) << BeatBytesLog2;

  // TABLE RECORD
  assign record_valid = handoff || (state_q == PLAN_REJECT);
  assign record_job = job_q;
  assign record_reject = (state_q == PLAN_REJECT);
  assign record_info.num_cb = count_q;
  assign record_info.tb_bits = (count_q != OneBlock) ? (k_prime_q - CbCrcBits) : k_prime_q;
  assign record_info.crc_sel = crc_long_q ? CRC_SEL_TB24A : CRC_SEL_TB16;
  assign record_info.out_addr = out_addr_q;
  assign record_span = span_q;

endmodule
