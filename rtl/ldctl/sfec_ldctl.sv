// LDPC engine controller: dispatch, schedules of both engines and hard-decision output.
module sfec_ldctl
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic                  clk,
    input logic                  rst_n,
          sfec_llr_if.sink       llr_in,
          sfec_hd_if.source      hd0,
          sfec_hd_if.source      hd1,
          sfec_status_if.engines status,
          sfec_eng_if.ctl        eng0,
          sfec_eng_if.ctl        eng1
);

  // DISPATCH
  logic       [ NumEngines-1:0] load_valid;
  logic                         load_bank;
  logic       [ColumnWidth-1:0] load_column;
  logic       [ GroupWidth-1:0] load_group;
  llr_group_t                   load_llr;
  logic       [ NumEngines-1:0] block_valid;
  logic       [ NumEngines-1:0] block_bank;
  group_cmd_t [ NumEngines-1:0] block_cmd;
  logic       [ NumEngines-1:0] block_take;
  logic       [ NumEngines-1:0] release_valid;
  logic       [ NumEngines-1:0] release_bank;

  logic       [ NumEngines-1:0] engine_busy;
  logic       [ NumEngines-1:0] engine_working;

  sfec_ldctl_dispatch #(
      .Lanes(Lanes)
  ) u_dispatch (
      .clk          (clk),
      .rst_n        (rst_n),
      .llr_valid    (llr_in.valid),
      .llr_ready    (llr_in.ready),
      .llr_sop      (llr_in.sop),
      .llr_eop      (llr_in.eop),
      .llr_cmd      (llr_in.cmd),
      .llr_column   (llr_in.column),
      .llr_group    (llr_in.group),
      .llr_data     (llr_in.llr),
      .load_valid   (load_valid),
      .load_bank    (load_bank),
      .load_column  (load_column),
      .load_group   (load_group),
      .load_llr     (load_llr),
      .engine_busy  (engine_busy),
      .block_valid  (block_valid),
      .block_bank   (block_bank),
      .block_cmd    (block_cmd),
      .block_take   (block_take),
      .release_valid(release_valid),
      .release_bank (release_bank)
  );

  // ENGINES
  logic [NumEngines-1:0] engine_done;

  sfec_ldctl_engine #(
      .Lanes(Lanes)
  ) u_engine0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_valid  (block_valid[0]),
      .block_bank   (block_bank[0]),
      .block_cmd    (block_cmd[0]),
      .block_take   (block_take[0]),
      .release_valid(release_valid[0]),
      .release_bank (release_bank[0]),
      .load_valid   (load_valid[0]),
      .load_bank    (load_bank),
      .load_column  (load_column),
      .load_group   (load_group),
      .load_llr     (load_llr),
      .eng          (eng0),
      .hd           (hd0),
      .busy         (engine_busy[0]),
      .working      (engine_working[0]),
      .done         (engine_done[0])
  );

  sfec_ldctl_engine #(
      .Lanes(Lanes)
  ) u_engine1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_valid  (block_valid[1]),
      .block_bank   (block_bank[1]),
      .block_cmd    (block_cmd[1]),
      .block_take   (block_take[1]),
      .release_valid(release_valid[1]),
      .release_bank (release_bank[1]),
      .load_valid   (load_valid[1]),
      .load_bank    (load_bank),
      .load_column  (load_column),
      .load_group   (load_group),
      .load_llr     (load_llr),
      .eng          (eng1),
      .hd           (hd1),
      .busy         (engine_busy[1]),
      .working      (engine_working[1]),
      .done         (engine_done[1])
  );

  // STATUS
  // The busy counters leave out cycles in which a decoded block waits for room in the
  // output buffer
  // Both engines can finish in one cycle; the second pulse follows a cycle later.
  logic [1:0] done_count;
  logic [1:0] done_total;

  assign done_total = done_count + 2'(engine_done[0]) + 2'(engine_done[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.engine_busy <= '0;
      status.blocks_done <= 1'b0;
      done_count         <= '0;
    end else begin
      status.engine_busy <= engine_working;
      status.blocks_done <= (done_total != '0);
      done_count         <= (done_total != '0) ? done_total - 1'b1 : '0;
    end
  end

endmodule
