// Dispatch of code blocks to the first free bank of the two engines.
module sfec_ldctl_dispatch
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // LLR STREAM
    input  logic                                     llr_valid,
    output logic                                     llr_ready,
    input  logic                                     llr_sop,
    input  logic                                     llr_eop,
    input  cb_cmd_t                                  llr_cmd,
    input  logic       [ColumnWidth-1:0]             llr_column,
    input  logic       [ GroupWidth-1:0]             llr_group,
    input  llr_group_t                               llr_data,
    // BANK LOAD
    output logic       [ NumEngines-1:0]             load_valid,
    output logic                                     load_bank,
    output logic       [ColumnWidth-1:0]             load_column,
    output logic       [ GroupWidth-1:0]             load_group,
    output llr_group_t                               load_llr,
    // BLOCK HANDOFF
    output logic       [ NumEngines-1:0]             block_valid,
    output logic       [ NumEngines-1:0]             block_bank,
    output cb_cmd_t    [ NumEngines-1:0]             block_cmd,
    input  logic       [ NumEngines-1:0]             block_take,
    input  logic       [ NumEngines-1:0]             release_valid,
    input  logic       [ NumEngines-1:0]             release_bank
);

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_LOADING,
    BANK_FULL,
    BANK_DECODING
  } bank_state_e;

  bank_state_e [NumEngines-1:0][NumBanks-1:0] bank_state;
  cb_cmd_t     [NumEngines-1:0][NumBanks-1:0] bank_cmd;

  // BANK CHOICE
  // An engine with both banks free is preferred, so that a new block starts at once.
  logic [NumEngines-1:0][NumBanks-1:0] bank_free;
  logic any_free;
  logic chosen_engine;
  logic chosen_bank;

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

  // LOADING
  logic loading;
  logic target_engine;
  logic target_bank;
  logic accept;
  logic beat_engine;
  logic beat_bank;

  assign llr_ready = loading || any_free;
  assign accept = llr_valid && llr_ready;
  assign beat_engine = loading ? target_engine : chosen_engine;
  assign beat_bank = loading ? target_bank : chosen_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading       <= 1'b0;
      target_engine <= 1'b0;
      target_bank   <= 1'b0;
    end else if (accept) begin
      loading       <= !llr_eop;
      target_engine <= beat_engine;
      target_bank   <= beat_bank;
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
    load_group  <= llr_group;
    load_llr    <= llr_data;
  end

  always_ff @(posedge clk) begin
    if (accept && llr_sop) begin
      bank_cmd[beat_engine][beat_bank] <= llr_cmd;
    end
  end

  // DECODE ORDER
  // Each engine decodes its banks in the order they finished loading.
  logic [NumEngines-1:0][NumBanks-1:0] order;
  logic [NumEngines-1:0][1:0] order_count;
  logic filled;

  assign filled = accept && llr_eop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order       <= '0;
      order_count <= '0;
    end else begin
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        logic push;
        logic pop;
        push = filled && (beat_engine == 1'(engine));
        pop  = block_take[engine];
        if (pop) begin
          order[engine][0] <= order[engine][1];
        end
        if (push) begin
          if (order_count[engine] == 2'd0 || (order_count[engine] == 2'd1 && pop)) begin
            order[engine][0] <= beat_bank;
          end else begin
            order[engine][1] <= beat_bank;
          end
        end
        order_count[engine] <= order_count[engine] + 2'(push) - 2'(pop);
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
      bank_state <= '{default: BANK_FREE};
    end else begin
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        if (release_valid[engine]) begin
          bank_state[engine][release_bank[engine]] <= BANK_FREE;
        end
        if (block_take[engine]) begin
          bank_state[engine][block_bank[engine]] <= BANK_DECODING;
        end
      end
      if (accept && llr_sop) begin
        bank_state[beat_engine][beat_bank] <= BANK_LOADING;
      end
      if (filled) begin
        bank_state[beat_engine][beat_bank] <= BANK_FULL;
      end
    end
  end

endmodule
