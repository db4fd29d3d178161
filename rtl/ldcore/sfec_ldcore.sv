// Layered min-sum LDPC engine datapath with ping-pong LLR and APP banks.
module sfec_ldcore
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic            clk,
    input logic            rst_n,
          sfec_eng_if.core eng
);

  localparam int unsigned Groups = Lanes / GroupLanes;
  localparam int unsigned QAddrWidth = $clog2(NumSlots * MaxDegree);
  localparam int unsigned RowAddrWidth = $clog2(MaxRows);

  localparam int unsigned QGroupBits = GroupLanes * unsigned'($bits(q_entry_t));

  typedef q_entry_t [GroupLanes-1:0] q_group_t;

  typedef struct packed {
    logic                   readout;
    logic [SlotWidth-1:0]   slot;
    logic [DegreeWidth-1:0] index;
    logic [RowWidth-1:0]    row;
    logic                   first;
    logic                   last;
    logic                   fresh;
  } read_tag_t;

  typedef struct packed {
    logic [ColumnWidth-1:0] column;
    logic [MaxSegments-1:0] segments;
  } write_tag_t;

  // SHIFT AMOUNTS
  // Rotation by s within Z uses s, s + Lanes - Z and Z - s.
  logic [ShiftWidth-1:0] wrap_offset;

  assign wrap_offset = ShiftWidth'(Lanes) - eng.z;

  // BANKS
  app_t [NumBanks-1:0][Lanes-1:0] bank_read_data;
  app_t [Lanes-1:0] write_app;
  logic [Groups-1:0] write_groups;
  logic write_valid_4;
  write_tag_t write_tag_4;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    sfec_ldcore_bank #(
        .Lanes(Lanes)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .load_we     (eng.load_valid && (eng.load_bank == 1'(unsigned'(bank)))),
        .load_column (eng.load_column),
        .load_group  (eng.load_group),
        .load_llr    (eng.load_llr),
        .write_groups((eng.decode_bank == 1'(unsigned'(bank))) ? write_groups : '0),
        .write_column(write_tag_4.column),
        .write_data  (write_app),
        .read_enable (eng.rd_valid && (eng.decode_bank == 1'(unsigned'(bank)))),
        .read_column (eng.rd_column),
        .read_data   (bank_read_data[bank])
    );
  end

  // READ PIPELINE
  logic read_valid_1;
  logic read_valid_2;
  logic read_valid_3;
  read_tag_t read_tag_1;
  read_tag_t read_tag_2;
  read_tag_t read_tag_3;
  logic [ShiftWidth-1:0] read_near_1;
  logic [ShiftWidth-1:0] read_far_1;
  logic [ShiftWidth-1:0] read_limit_1;
  logic read_bank_1;
  logic read_bypass_1;
  logic [BypassWidth-1:0] read_source_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_1 <= 1'b0;
      read_valid_2 <= 1'b0;
      read_valid_3 <= 1'b0;
    end else begin
      read_valid_1 <= eng.rd_valid;
      read_valid_2 <= read_valid_1;
      read_valid_3 <= read_valid_2;
    end
  end

  always_ff @(posedge clk) begin
    read_tag_1.readout <= eng.rd_readout;
    read_tag_1.slot    <= eng.rd_slot;
    read_tag_1.index   <= eng.rd_index;
    read_tag_1.row     <= eng.rd_row;
    read_tag_1.first   <= eng.rd_first;
    read_tag_1.last    <= eng.rd_last;
    read_tag_1.fresh   <= eng.rd_fresh;
    read_near_1        <= eng.rd_shift;
    read_far_1         <= eng.rd_shift + wrap_offset;
    read_limit_1       <= eng.z - eng.rd_shift;
    read_bank_1        <= eng.decode_bank;
    read_bypass_1      <= eng.rd_bypass;
    read_source_1      <= eng.rd_source;
    read_tag_2         <= read_tag_1;
    read_tag_3         <= read_tag_2;
  end

  app_t [Lanes-1:0] read_app;
  app_t [Lanes-1:0] rotated_app;
  app_t [Lanes-1:0] update_app;
  app_t [BypassDepth-1:1][Lanes-1:0] bypass_held;
  app_t [Lanes-1:0] bypass_app;

  // WRITE BYPASS
  // The new A of the last four write decisions, unrotated, until the bank holds it. A read
  // that names one of them takes it in place of the bank data, and its shift is the
  // difference of the two rows' shifts.
  always_ff @(posedge clk) begin
    bypass_held[1] <= update_app;
    for (int unsigned age = 2; age < BypassDepth; age++) begin
      bypass_held[age] <= bypass_held[age-1];
    end
  end

  assign bypass_app = (read_source_1 == '0) ? update_app : bypass_held[read_source_1];
  assign read_app   = read_bypass_1 ? bypass_app : bank_read_data[read_bank_1];

  sfec_ldcore_shifter #(
      .Lanes(Lanes),
      .Width(AppWidth)
  ) u_read_shifter (
      .clk       (clk),
      .data_in   (read_app),
      .pack      (eng.pack),
      .shift_near(read_near_1),
      .shift_far (read_far_1),
      .limit     (read_limit_1),
      .data_out  (rotated_app)
  );

  // HARD DECISIONS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng.hd_valid <= 1'b0;
    end else begin
      eng.hd_valid <= read_valid_1 && read_tag_1.readout;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      eng.hd[lane] <= negative(read_app[lane]);
    end
  end

  // CHECK-NODE STORE
  logic                          cn_we;
  logic       [RowAddrWidth-1:0] cn_waddr;
  cn_record_t [       Lanes-1:0] cn_wdata;
  cn_record_t [       Lanes-1:0] cn_rdata;
  logic                          cn_re;

  // Read once per layer; the RAM output holds for the rest of the layer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cn_re <= 1'b0;
    end else begin
      cn_re <= read_valid_1 && !read_tag_1.readout && read_tag_1.first && !read_tag_1.fresh;
    end
  end

  sfec_ldcore_store #(
      .Lanes(Lanes)
  ) u_cn_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_enable(cn_we),
      .write_row   (cn_waddr),
      .write_data  (cn_wdata),
      .read_enable (cn_re),
      .read_row    (read_tag_2.row),
      .read_data   (cn_rdata)
  );

  // CHECK-NODE UNITS
  logic                       q_we;
  logic      [QAddrWidth-1:0] q_waddr;
  q_entry_t  [     Lanes-1:0] q_wdata;
  logic                       final_valid;
  logic      [ SlotWidth-1:0] final_slot;
  cn_final_t [     Lanes-1:0] final_data;

  sfec_ldcore_cnu #(
      .Lanes(Lanes)
  ) u_cnu (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (read_valid_3 && !read_tag_3.readout),
      .slot       (read_tag_3.slot),
      .index      (read_tag_3.index),
      .row        (read_tag_3.row),
      .first      (read_tag_3.first),
      .last       (read_tag_3.last),
      .fresh      (read_tag_3.fresh),
      .app        (rotated_app),
      .record     (cn_rdata),
      .q_we       (q_we),
      .q_addr     (q_waddr),
      .q_data     (q_wdata),
      .cn_we      (cn_we),
      .cn_addr    (cn_waddr),
      .cn_data    (cn_wdata),
      .final_valid(final_valid),
      .final_slot (final_slot),
      .final_data (final_data)
  );

  // Q BUFFER
  q_entry_t [Lanes-1:0] q_rdata;
  logic [QAddrWidth-1:0] q_raddr;

  assign q_raddr = QAddrWidth'(eng.wr_slot) * QAddrWidth'(MaxDegree) + QAddrWidth'(eng.wr_index);

  for (genvar group = 0; group < Groups; group++) begin : g_q_group
    localparam int unsigned First = unsigned'(group) * GroupLanes;

    logic [QGroupBits-1:0] group_read_data;

    sfec_ram_1r1w_group #(
        .Width(QGroupBits),
        .Depth(NumSlots * MaxDegree)
    ) u_ram (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (q_we),
        .write_address(q_waddr),
        .write_data   (QGroupBits'(q_wdata[First+:GroupLanes])),
        .read_enable  (eng.wr_valid),
        .read_address (q_raddr),
        .read_data    (group_read_data)
    );

    assign q_rdata[First+:GroupLanes] = q_group_t'(group_read_data);
  end

  // WRITE PIPELINE
  logic write_valid_1;
  logic write_valid_2;
  logic write_valid_3;
  write_tag_t write_tag_1;
  logic [SlotWidth-1:0] write_slot_1;
  logic [DegreeWidth-1:0] write_index_1;
  logic write_first_1;
  logic write_last_1;
  write_tag_t write_tag_2;
  write_tag_t write_tag_3;
  logic [ShiftWidth-1:0] write_near_1;
  logic [ShiftWidth-1:0] write_far_1;
  logic [ShiftWidth-1:0] write_limit_1;
  logic [ShiftWidth-1:0] write_near_2;
  logic [ShiftWidth-1:0] write_far_2;
  logic [ShiftWidth-1:0] write_limit_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_1 <= 1'b0;
      write_valid_2 <= 1'b0;
      write_valid_3 <= 1'b0;
      write_valid_4 <= 1'b0;
    end else begin
      write_valid_1 <= eng.wr_valid;
      write_valid_2 <= write_valid_1;
      write_valid_3 <= write_valid_2;
      write_valid_4 <= write_valid_3;
    end
  end

  always_ff @(posedge clk) begin
    write_tag_1.column   <= eng.wr_column;
    write_tag_1.segments <= eng.wr_segments;
    write_slot_1         <= eng.wr_slot;
    write_index_1        <= eng.wr_index;
    write_first_1        <= eng.wr_first;
    write_last_1         <= eng.wr_last;
    write_near_1         <= eng.wr_shift;
    write_far_1          <= eng.wr_shift + wrap_offset;
    write_limit_1        <= eng.z - eng.wr_shift;
    write_near_2         <= write_near_1;
    write_far_2          <= write_far_1;
    write_limit_2        <= write_limit_1;
    write_tag_2          <= write_tag_1;
    write_tag_3          <= write_tag_2;
    write_tag_4          <= write_tag_3;
  end

  sfec_ldcore_update #(
      .Lanes(Lanes)
  ) u_update (
      .clk        (clk),
      .rst_n      (rst_n),
      .z          (eng.z),
      .pack       (eng.pack),
      .final_valid(final_valid),
      .final_slot (final_slot),
      .final_data (final_data),
      .valid      (write_valid_1),
      .slot       (write_slot_1),
      .index      (write_index_1),
      .first      (write_first_1),
      .last       (write_last_1),
      .q_entry    (q_rdata),
      .app        (update_app),
      .et_valid   (eng.et_valid),
      .et_ok      (eng.et_ok)
  );

  sfec_ldcore_shifter #(
      .Lanes(Lanes),
      .Width(AppWidth)
  ) u_write_shifter (
      .clk       (clk),
      .data_in   (update_app),
      .pack      (eng.pack),
      .shift_near(write_near_2),
      .shift_far (write_far_2),
      .limit     (write_limit_2),
      .data_out  (write_app)
  );

  // SEGMENT WRITE ENABLES
  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      logic [SegmentWidth-1:0] segment;
      case (eng.pack)
        PACK_ONE:  segment = '0;
        PACK_TWO:  segment = SegmentWidth'((group * GroupLanes) / (Lanes / 2));
        PACK_FOUR: segment = SegmentWidth'((group * GroupLanes) / (Lanes / 4));
        default:   segment = '0;
      endcase
      write_groups[group] = write_valid_4 && write_tag_4.segments[segment];
    end
  end

endmodule
