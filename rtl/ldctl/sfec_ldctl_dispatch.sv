// Dispatch of code blocks to the banks of the two engines, packing small blocks into groups.
module sfec_ldctl_dispatch
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // LLR STREAM
    input  logic                         llr_valid,
    output logic                         llr_ready,
    input  logic                         llr_sop,
    input  logic                         llr_eop,
    // The command also carries rate-recovery and HARQ fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cb_cmd_t                      llr_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ColumnWidth-1:0] llr_column,
    input  logic       [ GroupWidth-1:0] llr_group,
    input  llr_group_t                   llr_data,
    // BANK LOAD
    output logic       [ NumEngines-1:0] load_valid,
    output logic                         load_bank,
    output logic       [ColumnWidth-1:0] load_column,
    output logic       [ GroupWidth-1:0] load_group,
    output llr_group_t                   load_llr,
    // BLOCK HANDOFF
    input  logic       [ NumEngines-1:0] engine_busy,
    output logic       [ NumEngines-1:0] block_valid,
    output logic       [ NumEngines-1:0] block_bank,
    output group_cmd_t [ NumEngines-1:0] block_cmd,
    input  logic       [ NumEngines-1:0] block_take,
    input  logic       [ NumEngines-1:0] release_valid,
    input  logic       [ NumEngines-1:0] release_bank
);

  localparam int unsigned Groups = Lanes / GroupLanes;

  bank_state_e [NumEngines-1:0][NumBanks-1:0]      bank_state;
  group_cmd_t  [NumEngines-1:0][NumBanks-1:0]      bank_cmd;
  logic        [NumEngines-1:0][NumBanks-1:0][2:0] bank_count;

  // BANK CHOICE
  // An engine with both banks free is preferred, so that a new group starts at once.
  logic        [NumEngines-1:0][NumBanks-1:0]      bank_free;
  logic                                            any_free;
  logic                                            chosen_engine;
  logic                                            chosen_bank;

  always_comb begin
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        bank_free[engine][bank] = (bank_state[engine][bank] == BANK_FREE);
      end
    end
    any_free = |bank_free;
    if (&bank_free[0]) begin
      chosen_engine = 1'b0;
    end else if (&bank_free[1]) begin
      chosen_engine = 1'b1;
    end else begin
      chosen_engine = !(|bank_free[0]);
    end
    chosen_bank = !bank_free[chosen_engine][0];
  end

  // OPEN GROUP
  // The last group started stays open for compatible blocks until it is full or an
  // incompatible block starts. On an idle engine it closes only after HoldCycles cycles
  // without a new block, because rate recovery and HARQ leave up to 11 idle cycles
  // between two blocks that follow each other.
  localparam int unsigned HoldCycles = 16;
  localparam int unsigned HoldWidth = $clog2(HoldCycles + 1);

  logic                  open_valid;
  logic                  open_engine;
  logic                  open_bank;
  pack_e                 open_pack;
  logic  [ RowWidth-1:0] open_rows;
  logic  [          2:0] open_count;
  logic                  compatible;
  logic                  close;
  logic                  close_incompatible;
  logic                  close_hold;
  logic  [HoldWidth-1:0] hold_count;
  logic                  held;

  assign open_pack = bank_cmd[open_engine][open_bank].pack;
  assign open_rows = bank_cmd[open_engine][open_bank].rows;
  assign open_count = bank_count[open_engine][open_bank];
  assign compatible = open_valid &&
      (llr_cmd.base_graph == bank_cmd[open_engine][open_bank].base_graph) &&
      (llr_cmd.z == bank_cmd[open_engine][open_bank].z) &&
      (llr_cmd.max_iter == bank_cmd[open_engine][open_bank].max_iter) &&
      (open_count < capacity_of(
      open_pack
  ));

  // LOADING
  logic loading;
  logic target_engine;
  logic target_bank;
  logic [SegmentWidth-1:0] target_segment;
  logic [GroupWidth-1:0] target_base;
  logic accept;
  logic starts;
  logic beat_engine;
  logic beat_bank;
  logic [SegmentWidth-1:0] beat_segment;
  logic [GroupWidth-1:0] beat_base;
  pack_e new_pack;

  assign starts = llr_valid && llr_sop && !loading;
  // A loading bank takes every beat, and a block's first beat needs a bank that fits it.
  assign llr_ready = loading || (llr_sop && (compatible || any_free));
  assign accept = llr_valid && llr_ready;
  assign new_pack = pack_of(llr_cmd.z, Lanes);

  always_comb begin
    if (loading) begin
      beat_engine  = target_engine;
      beat_bank    = target_bank;
      beat_segment = target_segment;
      beat_base    = target_base;
    end else if (compatible) begin
      beat_engine  = open_engine;
      beat_bank    = open_bank;
      beat_segment = SegmentWidth'(open_count);
      beat_base    = GroupWidth'(open_count) * GroupWidth'(Groups >> open_pack);
    end else begin
      beat_engine  = chosen_engine;
      beat_bank    = chosen_bank;
      beat_segment = '0;
      beat_base    = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading        <= 1'b0;
      target_engine  <= 1'b0;
      target_bank    <= 1'b0;
      target_segment <= '0;
      target_base    <= '0;
    end else if (accept) begin
      loading        <= !llr_eop;
      target_engine  <= beat_engine;
      target_bank    <= beat_bank;
      target_segment <= beat_segment;
      target_base    <= beat_base;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= '0;
    end else begin
      load_valid <= '0;
      if (accept) begin
        load_valid[beat_engine] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    load_bank   <= beat_bank;
    load_column <= llr_column;
    load_group  <= llr_group + beat_base;
    load_llr    <= llr_data;
  end

  // GROUP RECORD
  logic filled;
  logic full;

  assign filled = accept && llr_eop;
  assign full = filled && ((bank_count[beat_engine][beat_bank] + 1'b1) == capacity_of(
      bank_cmd[beat_engine][beat_bank].pack
  ));
  assign held = (hold_count == HoldWidth'(HoldCycles));
  assign close_incompatible = open_valid && !loading && starts && !compatible;
  assign close_hold = open_valid && !loading && !starts && !engine_busy[open_engine] && held;
  assign close = close_incompatible || close_hold;

  // HOLD
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= '0;
    end else if (filled) begin
      hold_count <= '0;
    end else if (open_valid && !held) begin
      hold_count <= hold_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && llr_sop) begin
      if (!compatible) begin
        bank_cmd[beat_engine][beat_bank].base_graph <= llr_cmd.base_graph;
        bank_cmd[beat_engine][beat_bank].z          <= llr_cmd.z;
        bank_cmd[beat_engine][beat_bank].z_set      <= llr_cmd.z_set;
        bank_cmd[beat_engine][beat_bank].max_iter   <= llr_cmd.max_iter;
        bank_cmd[beat_engine][beat_bank].pack       <= new_pack;
        bank_cmd[beat_engine][beat_bank].present    <= MaxSegments'(1);
        bank_cmd[beat_engine][beat_bank].rows       <= llr_cmd.rows;
      end else begin
        bank_cmd[beat_engine][beat_bank].present[beat_segment] <= 1'b1;
        if (llr_cmd.rows > open_rows) begin
          bank_cmd[beat_engine][beat_bank].rows <= llr_cmd.rows;
        end
      end
      bank_cmd[beat_engine][beat_bank].segment[beat_segment].job        <= llr_cmd.job;
      bank_cmd[beat_engine][beat_bank].segment[beat_segment].index      <= llr_cmd.index;
      bank_cmd[beat_engine][beat_bank].segment[beat_segment].k_prime    <= llr_cmd.k_prime;
      bank_cmd[beat_engine][beat_bank].segment[beat_segment].crc_sel    <= llr_cmd.crc_sel;
      bank_cmd[beat_engine][beat_bank].segment[beat_segment].rows       <= llr_cmd.rows;
      bank_cmd[beat_engine][beat_bank].segment[beat_segment].early_term <= llr_cmd.early_term;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid  <= 1'b0;
      open_engine <= 1'b0;
      open_bank   <= 1'b0;
    end else if (filled) begin
      open_valid  <= !full;
      open_engine <= beat_engine;
      open_bank   <= beat_bank;
    end else if (close || (accept && llr_sop)) begin
      open_valid <= 1'b0;
    end
  end

  // DECODE ORDER
  // Each engine decodes its banks in the order their groups closed.
  logic [NumEngines-1:0][NumBanks-1:0] order;
  logic [NumEngines-1:0][1:0] order_count;

  logic [NumEngines-1:0] order_push;
  logic [NumEngines-1:0] order_bank;

  always_comb begin
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      order_push[engine] = (full && (beat_engine == 1'(engine))) ||
          (close && (open_engine == 1'(engine)));
      order_bank[engine] = (full && (beat_engine == 1'(engine))) ? beat_bank : open_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order       <= '0;
      order_count <= '0;
    end else begin
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        if (block_take[engine]) begin
          order[engine][0] <= order[engine][1];
        end
        if (order_push[engine]) begin
          if ((order_count[engine] == 2'd0) ||
              ((order_count[engine] == 2'd1) && block_take[engine])) begin
            order[engine][0] <= order_bank[engine];
          end else begin
            order[engine][1] <= order_bank[engine];
          end
        end
        order_count[engine] <= order_count[engine] + 2'(order_push[engine]) -
            2'(block_take[engine]);
      end
    end
  end

  always_comb begin
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      block_valid[engine] = (order_count[engine] != 2'd0);
      block_bank[engine]  = order[engine][0];
      block_cmd[engine]   = bank_cmd[engine][order[engine][0]];
    end
  end

  // BANK OWNERSHIP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          bank_state[engine][bank] <= BANK_FREE;
          bank_count[engine][bank] <= '0;
        end
      end
    end else begin
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        if (release_valid[engine]) begin
          bank_state[engine][release_bank[engine]] <= BANK_FREE;
        end
        if (block_take[engine]) begin
          bank_state[engine][block_bank[engine]] <= BANK_DECODING;
        end
      end
      if (accept && llr_sop && !compatible) begin
        bank_state[beat_engine][beat_bank] <= BANK_LOADING;
        bank_count[beat_engine][beat_bank] <= '0;
      end
      if (filled) begin
        bank_count[beat_engine][beat_bank] <= bank_count[beat_engine][beat_bank] + 1'b1;
      end
      if (full) begin
        bank_state[beat_engine][beat_bank] <= BANK_FULL;
      end
      if (close) begin
        bank_state[open_engine][open_bank] <= BANK_FULL;
      end
    end
  end

endmodule
