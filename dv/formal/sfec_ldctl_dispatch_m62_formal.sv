// Reset value of the hold counter of sfec_ldctl_dispatch, against its copy with planted fault M62.
module sfec_ldctl_dispatch_m62_formal
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         llr_valid,
    input logic                         llr_sop,
    input logic                         llr_eop,
    input cb_cmd_t                      llr_cmd,
    input logic       [ColumnWidth-1:0] llr_column,
    input logic       [ GroupWidth-1:0] llr_group,
    input llr_group_t                   llr_data,
    input logic       [ NumEngines-1:0] engine_busy,
    input logic       [ NumEngines-1:0] block_take,
    input logic       [ NumEngines-1:0] release_valid,
    input logic       [ NumEngines-1:0] release_bank
);

  // DESIGN AND PLANTED COPY
  logic                         gold_llr_ready;
  logic       [ NumEngines-1:0] gold_load_valid;
  logic                         gold_load_bank;
  logic       [ColumnWidth-1:0] gold_load_column;
  logic       [ GroupWidth-1:0] gold_load_group;
  llr_group_t                   gold_load_llr;
  logic       [ NumEngines-1:0] gold_block_valid;
  logic       [ NumEngines-1:0] gold_block_bank;
  group_cmd_t [ NumEngines-1:0] gold_block_cmd;

  logic                         planted_llr_ready;
  logic       [ NumEngines-1:0] planted_load_valid;
  logic                         planted_load_bank;
  logic       [ColumnWidth-1:0] planted_load_column;
  logic       [ GroupWidth-1:0] planted_load_group;
  llr_group_t                   planted_load_llr;
  logic       [ NumEngines-1:0] planted_block_valid;
  logic       [ NumEngines-1:0] planted_block_bank;
  group_cmd_t [ NumEngines-1:0] planted_block_cmd;

  sfec_ldctl_dispatch u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .llr_valid    (llr_valid),
      .llr_ready    (gold_llr_ready),
      .llr_sop      (llr_sop),
      .llr_eop      (llr_eop),
      .llr_cmd      (llr_cmd),
      .llr_column   (llr_column),
      .llr_group    (llr_group),
      .llr_data     (llr_data),
      .load_valid   (gold_load_valid),
      .load_bank    (gold_load_bank),
      .load_column  (gold_load_column),
      .load_group   (gold_load_group),
      .load_llr     (gold_load_llr),
      .engine_busy  (engine_busy),
      .block_valid  (gold_block_valid),
      .block_bank   (gold_block_bank),
      .block_cmd    (gold_block_cmd),
      .block_take   (block_take),
      .release_valid(release_valid),
      .release_bank (release_bank)
  );

  sfec_ldctl_dispatch_m62 u_planted (
      .clk          (clk),
      .rst_n        (rst_n),
      .llr_valid    (llr_valid),
      .llr_ready    (planted_llr_ready),
      .llr_sop      (llr_sop),
      .llr_eop      (llr_eop),
      .llr_cmd      (llr_cmd),
      .llr_column   (llr_column),
      .llr_group    (llr_group),
      .llr_data     (llr_data),
      .load_valid   (planted_load_valid),
      .load_bank    (planted_load_bank),
      .load_column  (planted_load_column),
      .load_group   (planted_load_group),
      .load_llr     (planted_load_llr),
      .engine_busy  (engine_busy),
      .block_valid  (planted_block_valid),
      .block_bank   (planted_block_bank),
      .block_cmd    (planted_block_cmd),
      .block_take   (block_take),
      .release_valid(release_valid),
      .release_bank (release_bank)
  );

  // REGISTER STATE
  // Every register of the dispatch but the hold counter
  `define SFEC_DISPATCH_STATE(u) { \
    u.loading, u.target_engine, u.target_bank, u.target_segment, u.target_base, \
    u.load_valid, u.load_bank, u.load_column, u.load_group, u.load_llr, u.bank_cmd, \
    u.open_valid, u.open_engine, u.open_bank, u.order, u.order_count, u.bank_state, \
    u.bank_count \
  }

  logic same_state;
  logic same_hold;
  logic same_ports;

  assign same_state = (`SFEC_DISPATCH_STATE(u_gold) == `SFEC_DISPATCH_STATE(u_planted));
  assign same_hold = (u_gold.hold_count == u_planted.hold_count);
  assign same_ports = ({gold_llr_ready, gold_load_valid, gold_load_bank, gold_load_column,
                        gold_load_group, gold_load_llr, gold_block_valid, gold_block_bank,
                        gold_block_cmd} ==
                       {planted_llr_ready, planted_load_valid, planted_load_bank,
                        planted_load_column, planted_load_group, planted_load_llr,
                        planted_block_valid, planted_block_bank, planted_block_cmd});

  `undef SFEC_DISPATCH_STATE

  // ENVIRONMENT
  // Both copies start in one state, hold counter included, in reset. They differ only in
  // what the reset writes.
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_n);
      assume (same_state);
      assume (same_hold);
    end
  end

  // PROPERTIES
  // The counters differ only while no group is open. A group opens only with the last beat
  // of a block, which clears both counters, so every other register and every port agree.
  always_comb begin
    if (!start_q) begin
      assert (same_state);
      assert (same_ports);
      if (u_gold.open_valid) begin
        assert (same_hold);
      end
    end
  end

endmodule
