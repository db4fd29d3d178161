// AXI4-Lite register file of the host with the ring registers and interrupts.
module sfec_host_regs
  import sfec_pkg::*;
  import sfec_host_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sfec_axil_if.slave axil,
    sfec_status_if.host status,
    output logic [NumRings-1:0] irq,
    output logic [NumRings-1:0] ring_enable,
    output weight_t [NumRings-1:0] ring_weight,
    output size_log2_t [NumRings-1:0] ring_size_log2,
    output beat_addr_t [NumRings-1:0] desc_base,
    output beat_addr_t [NumRings-1:0] cpl_base,
    output ring_index_t [NumRings-1:0] desc_prod,
    output ring_index_t [NumRings-1:0] cpl_cons,
    output logic [NumRings-1:0] limit_write,  // a write that can lower the fetch limits
    output logic [NumRings-1:0] ring_clear,  // CMD[0] accepted
    input ring_index_t [NumRings-1:0] desc_cons,
    input ring_index_t [NumRings-1:0] cpl_prod,
    input ring_index_t [NumRings-1:0] cpl_taken,
    input logic [NumRings-1:0] ring_halted,
    input logic [NumRings-1:0] cpl_writes_pending,
    input logic [NumRings-1:0] cpl_write_error
);

  localparam logic [31:0] IdValue = 32'h5FEC_0001;
  localparam logic [3:0] GlobalPage = 4'h0;
  localparam logic [3:0] RingPage = 4'h1;
  localparam size_log2_t SizeLog2Reset = size_log2_t'(RingSizeLog2Min);
  localparam weight_t WeightReset = weight_t'(1);
  localparam int unsigned BaseLoWidth = 32 - BeatBytesLog2;
  localparam int unsigned BaseHiWidth = AddrWidth - 32;
  localparam int unsigned CounterWidth = 32;

  typedef enum logic [5:0] {
    REG_ID             = 6'd0,
    REG_STATUS         = 6'd1,
    REG_HARQ_CTRL      = 6'd2,
    REG_IRQ_ENABLE     = 6'd3,
    REG_IRQ_STATUS     = 6'd4,
    REG_PERF_CTRL      = 6'd5,
    REG_CYCLE_COUNT    = 6'd6,
    REG_ENGINE0_BUSY   = 6'd7,
    REG_ENGINE1_BUSY   = 6'd8,
    REG_BLOCKS_DECODED = 6'd9
  } global_reg_e;

  typedef enum logic [3:0] {
    RING_DESC_BASE_LO = 4'd0,
    RING_DESC_BASE_HI = 4'd1,
    RING_CPL_BASE_LO  = 4'd2,
    RING_CPL_BASE_HI  = 4'd3,
    RING_SIZE_LOG2    = 4'd4,
    RING_CTRL         = 4'd5,
    RING_CMD          = 4'd6,
    RING_STATUS       = 4'd7,
    RING_DESC_PROD    = 4'd8,
    RING_DESC_CONS    = 4'd9,
    RING_CPL_PROD     = 4'd10,
    RING_CPL_CONS     = 4'd11
  } ring_reg_e;

  typedef struct packed {
    logic        mapped;
    logic        is_ring;
    ring_t       ring;
    global_reg_e global_reg;
    ring_reg_e   ring_reg;
  } decode_t;

  // Address bits [1:0] are ignored, so every access is to the whole word
  function automatic decode_t decode(logic [RegAddrWidth-1:2] address);
    decode_t result;
    result.is_ring = (address[11:8] == RingPage);
    result.ring = address[7:6];
    result.global_reg = global_reg_e'(address[7:2]);
    result.ring_reg = ring_reg_e'(address[5:2]);
    result.mapped = ((address[11:8] == GlobalPage) && (address[7:2] <= 6'(REG_BLOCKS_DECODED)))
        || (result.is_ring && (address[5:2] <= 4'(RING_CPL_CONS)));
    return result;
  endfunction

  // WRITE CHANNELS
  logic                         aw_full_q;
  logic      [RegAddrWidth-1:2] aw_addr_q;
  logic                         w_full_q;
  logic      [RegDataWidth-1:0] w_data_q;
  logic                         b_full_q;
  axi_resp_e                    b_resp_q;
  logic                         write_fire;
  decode_t                      write_decode;

  assign axil.awready = rst_n && !aw_full_q;
  assign axil.wready  = rst_n && !w_full_q;
  assign axil.bvalid  = rst_n && b_full_q;
  assign axil.bresp   = b_resp_q;
  assign write_fire   = aw_full_q && w_full_q && !b_full_q;
  assign write_decode = decode(aw_addr_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      b_full_q  <= 1'b0;
    end else begin
      if (axil.awvalid && axil.awready) begin
        aw_full_q <= 1'b1;
      end else if (write_fire) begin
        aw_full_q <= 1'b0;
      end

      if (axil.wvalid && axil.wready) begin
        w_full_q <= 1'b1;
      end else if (write_fire) begin
        w_full_q <= 1'b0;
      end

      if (write_fire) begin
        b_full_q <= 1'b1;
      end else if (axil.bready) begin
        b_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axil.awvalid && axil.awready) begin
      aw_addr_q <= axil.awaddr[RegAddrWidth-1:2];
    end
    if (axil.wvalid && axil.wready) begin
      w_data_q <= axil.wdata;
    end
    if (write_fire) begin
      b_resp_q <= write_decode.mapped ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
  end

  // Byte strobes and the byte offset within a word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_byte_lanes;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_byte_lanes = ^{axil.wstrb, axil.awaddr[1:0], axil.araddr[1:0]};

  // WRITE STROBES
  logic write_global;
  logic [NumRings-1:0] write_ring;

  assign write_global = write_fire && write_decode.mapped && !write_decode.is_ring;

  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      write_ring[ring] = write_fire && write_decode.mapped && write_decode.is_ring
          && (write_decode.ring == ring_t'(ring));
    end
  end

  // FETCH LIMIT WRITES
  // The fetch limits trail the registers by two cycles. A stale limit is only too large after
  // DESC_PROD or CPL_CONS moves back, or after a base, size or index clear, so only these
  // writes make the fetch wait. Moves of more than half the index range count as backwards.
  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      ring_index_t written;
      ring_index_t prod_step;
      ring_index_t cons_step;
      written   = w_data_q[RingIndexWidth-1:0];
      prod_step = written - desc_prod[ring];
      cons_step = written - cpl_cons[ring];

      case (write_decode.ring_reg)
        RING_DESC_PROD: begin
          limit_write[ring] = write_ring[ring] && prod_step[RingIndexWidth-1];
        end
        RING_CPL_CONS: begin
          limit_write[ring] = write_ring[ring] && cons_step[RingIndexWidth-1];
        end
        RING_DESC_BASE_LO, RING_DESC_BASE_HI, RING_SIZE_LOG2, RING_CMD: begin
          limit_write[ring] = write_ring[ring];
        end
        RING_CPL_BASE_LO, RING_CPL_BASE_HI, RING_CTRL, RING_STATUS, RING_DESC_CONS,
            RING_CPL_PROD: begin
          limit_write[ring] = 1'b0;
        end
        default: begin
          limit_write[ring] = 1'b0;
        end
      endcase
    end
  end

  // RING STATE
  logic [NumRings-1:0] ring_busy;
  logic [NumRings-1:0] ring_idle;
  logic [NumRings-1:0] ring_error_q;

  // A halted ring never reaches CPL_PROD = DESC_CONS, so busy follows its jobs in flight
  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      if (ring_halted[ring]) begin
        ring_busy[ring] = (desc_cons[ring] != cpl_taken[ring]) || cpl_writes_pending[ring];
      end else begin
        ring_busy[ring] = (desc_cons[ring] != cpl_prod[ring]);
      end
      ring_idle[ring] = !ring_enable[ring] && !ring_busy[ring];
      ring_clear[ring] = write_ring[ring] && (write_decode.ring_reg == RING_CMD)
          && w_data_q[CmdResetIndexBit] && ring_idle[ring];
    end
  end

  // RING REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_enable    <= '0;
      ring_weight    <= '{default: WeightReset};
      ring_size_log2 <= '{default: SizeLog2Reset};
      desc_base      <= '0;
      cpl_base       <= '0;
      desc_prod      <= '0;
      cpl_cons       <= '0;
      ring_error_q   <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        if (write_ring[ring]) begin
          case (write_decode.ring_reg)
            RING_DESC_BASE_LO: begin
              if (ring_idle[ring]) begin
                desc_base[ring][BaseLoWidth-1:0] <= w_data_q[31:BeatBytesLog2];
              end
            end
            RING_DESC_BASE_HI: begin
              if (ring_idle[ring]) begin
                desc_base[ring][BeatAddrWidth-1:BaseLoWidth] <= w_data_q[BaseHiWidth-1:0];
              end
            end
            RING_CPL_BASE_LO: begin
              if (ring_idle[ring]) begin
                cpl_base[ring][BaseLoWidth-1:0] <= w_data_q[31:BeatBytesLog2];
              end
            end
            RING_CPL_BASE_HI: begin
              if (ring_idle[ring]) begin
                cpl_base[ring][BeatAddrWidth-1:BaseLoWidth] <= w_data_q[BaseHiWidth-1:0];
              end
            end
            RING_SIZE_LOG2: begin
              if (ring_idle[ring] && (w_data_q[SizeLog2Width-1:0] >= size_log2_t'(RingSizeLog2Min))
                  && (w_data_q[SizeLog2Width-1:0] <= size_log2_t'(RingSizeLog2Max))) begin
                ring_size_log2[ring] <= w_data_q[SizeLog2Width-1:0];
              end
            end
            RING_CTRL: begin
              ring_enable[ring] <= w_data_q[CtrlEnableBit];
              ring_weight[ring] <= w_data_q[CtrlWeightLsb+:RingWeightWidth];
            end
            RING_DESC_PROD: begin
              desc_prod[ring] <= w_data_q[RingIndexWidth-1:0];
            end
            RING_CPL_CONS: begin
              cpl_cons[ring] <= w_data_q[RingIndexWidth-1:0];
            end
            RING_CMD, RING_STATUS, RING_DESC_CONS, RING_CPL_PROD: begin
            end
            default: begin
            end
          endcase
        end

        if (ring_clear[ring]) begin
          desc_prod[ring] <= '0;
          cpl_cons[ring]  <= '0;
        end

        // A failed completion write in the same cycle as CMD[1] leaves the error bit set
        if (cpl_write_error[ring]) begin
          ring_error_q[ring] <= 1'b1;
        end else if (write_ring[ring] && (write_decode.ring_reg == RING_CMD)
            && w_data_q[CmdClearErrorBit]) begin
          ring_error_q[ring] <= 1'b0;
        end
      end
    end
  end

  // GLOBAL REGISTERS
  logic [NumRings-1:0] irq_enable_q;
  logic [NumRings-1:0] irq_condition;
  logic                poison_clear_q;
  logic                perf_clear;

  assign perf_clear = write_global && (write_decode.global_reg == REG_PERF_CTRL)
      && w_data_q[PerfCtrlClearBit];
  assign status.poison_clear = poison_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_q   <= '0;
      poison_clear_q <= 1'b0;
    end else begin
      if (write_global && (write_decode.global_reg == REG_IRQ_ENABLE)) begin
        irq_enable_q <= w_data_q[NumRings-1:0];
      end
      poison_clear_q <= write_global && (write_decode.global_reg == REG_HARQ_CTRL)
          && w_data_q[HarqCtrlClearBit];
    end
  end

  // INTERRUPTS
  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      irq_condition[ring] = (cpl_prod[ring] != cpl_cons[ring]) || ring_error_q[ring];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= '0;
    end else begin
      irq <= irq_condition & irq_enable_q;
    end
  end

  // PERFORMANCE COUNTERS
  logic [CounterWidth-1:0] cycle_count_q;
  logic [CounterWidth-1:0] engine_busy_q[NumEngines];
  logic [CounterWidth-1:0] blocks_decoded_q;

  // A clear takes the place of that cycle's increments
  always_ff @(posedge clk) begin
    if (!rst_n || perf_clear) begin
      cycle_count_q    <= '0;
      engine_busy_q    <= '{default: '0};
      blocks_decoded_q <= '0;
    end else begin
      cycle_count_q <= cycle_count_q + 1'b1;
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        if (status.engine_busy[engine]) begin
          engine_busy_q[engine] <= engine_busy_q[engine] + 1'b1;
        end
      end
      if (status.blocks_done) begin
        blocks_decoded_q <= blocks_decoded_q + 1'b1;
      end
    end
  end

  // READ CHANNELS
  logic                         ar_full_q;
  logic      [RegAddrWidth-1:2] ar_addr_q;
  logic                         r_full_q;
  logic      [RegDataWidth-1:0] r_data_q;
  axi_resp_e                    r_resp_q;
  logic                         read_fire;
  decode_t                      read_decode;
  logic      [RegDataWidth-1:0] read_data;

  assign axil.arready = rst_n && !ar_full_q;
  assign axil.rvalid = rst_n && r_full_q;
  assign axil.rdata = r_data_q;
  assign axil.rresp = r_resp_q;
  assign read_fire = ar_full_q && !r_full_q;
  assign read_decode = decode(ar_addr_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      r_full_q  <= 1'b0;
    end else begin
      if (axil.arvalid && axil.arready) begin
        ar_full_q <= 1'b1;
      end else if (read_fire) begin
        ar_full_q <= 1'b0;
      end

      if (read_fire) begin
        r_full_q <= 1'b1;
      end else if (axil.rready) begin
        r_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axil.arvalid && axil.arready) begin
      ar_addr_q <= axil.araddr[RegAddrWidth-1:2];
    end
    if (read_fire) begin
      r_data_q <= read_data;
      r_resp_q <= read_decode.mapped ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
  end

  // READ MULTIPLEXER
  ring_t read_ring;

  assign read_ring = read_decode.ring;

  always_comb begin
    read_data = '0;
    if (read_decode.mapped && !read_decode.is_ring) begin
      case (read_decode.global_reg)
        REG_ID: read_data = IdValue;
        REG_STATUS: read_data[NumRings:0] = {status.poison_sticky, ring_error_q};
        REG_IRQ_ENABLE: read_data[NumRings-1:0] = irq_enable_q;
        REG_IRQ_STATUS: read_data[NumRings-1:0] = irq_condition;
        REG_CYCLE_COUNT: read_data = cycle_count_q;
        REG_ENGINE0_BUSY: read_data = engine_busy_q[0];
        REG_ENGINE1_BUSY: read_data = engine_busy_q[1];
        REG_BLOCKS_DECODED: read_data = blocks_decoded_q;
        REG_HARQ_CTRL, REG_PERF_CTRL: read_data = '0;
        default: read_data = '0;
      endcase
    end else if (read_decode.mapped) begin
      case (read_decode.ring_reg)
        RING_DESC_BASE_LO: read_data[31:BeatBytesLog2] = desc_base[read_ring][BaseLoWidth-1:0];
        RING_DESC_BASE_HI:
        read_data[BaseHiWidth-1:0] = desc_base[read_ring][BeatAddrWidth-1:BaseLoWidth];
        RING_CPL_BASE_LO: read_data[31:BeatBytesLog2] = cpl_base[read_ring][BaseLoWidth-1:0];
        RING_CPL_BASE_HI:
        read_data[BaseHiWidth-1:0] = cpl_base[read_ring][BeatAddrWidth-1:BaseLoWidth];
        RING_SIZE_LOG2: read_data[SizeLog2Width-1:0] = ring_size_log2[read_ring];
        RING_CTRL: begin
          read_data[CtrlEnableBit] = ring_enable[read_ring];
          read_data[CtrlWeightLsb+:RingWeightWidth] = ring_weight[read_ring];
        end
        RING_STATUS: read_data[1:0] = {ring_busy[read_ring], ring_error_q[read_ring]};
        RING_DESC_PROD: read_data[RingIndexWidth-1:0] = desc_prod[read_ring];
        RING_DESC_CONS: read_data[RingIndexWidth-1:0] = desc_cons[read_ring];
        RING_CPL_PROD: read_data[RingIndexWidth-1:0] = cpl_prod[read_ring];
        RING_CPL_CONS: read_data[RingIndexWidth-1:0] = cpl_cons[read_ring];
        RING_CMD: read_data = '0;
        default: read_data = '0;
      endcase
    end
  end

endmodule
