// Every close of a group in the dispatch, with its engine, bank, segments and reason.
module sfec_probe_group
  import sfec_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    // LAST BEAT OF A BLOCK
    input logic                 filled,
    // FULL GROUP
    input logic                 full,
    input logic                 full_engine,
    input logic                 full_bank,
    input logic [          2:0] full_segments,
    input logic [          2:0] full_capacity,
    input logic [   ZWidth-1:0] full_z,
    input logic [IterWidth-1:0] full_max_iter,
    // OPEN GROUP CLOSED
    input logic                 close_incompatible,
    input logic                 close_hold,
    input logic                 open_engine,
    input logic                 open_bank,
    input logic [          2:0] open_segments,
    input logic [          2:0] open_capacity,
    input logic [   ZWidth-1:0] open_z,
    input logic [IterWidth-1:0] open_max_iter
);

  localparam int ReasonFull = 0;
  localparam int ReasonIncompatible = 1;
  localparam int ReasonHold = 2;

  import "DPI-C" function void sfec_group_close(
    input int engine,
    input int bank,
    input int segments,
    input int capacity,
    input int reason,
    input int z,
    input int max_iter,
    input int waited
  );

  logic [31:0] cycle_q;
  logic [31:0] filled_q;
  logic [31:0] wait_cycles;

  // Cycles from the last beat of the group's last block to its close
  assign wait_cycles = cycle_q - filled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q  <= '0;
      filled_q <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      if (filled) filled_q <= cycle_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (full) begin
        sfec_group_close(int'(full_engine), int'(full_bank), int'(full_segments),
                         int'(full_capacity), ReasonFull, int'(full_z), int'(full_max_iter), 0);
      end
      if (close_incompatible || close_hold) begin
        sfec_group_close(int'(open_engine), int'(open_bank), int'(open_segments),
                         int'(open_capacity), close_hold ? ReasonHold : ReasonIncompatible,
                         int'(open_z), int'(open_max_iter), int'(wait_cycles));
      end
    end
  end

endmodule

bind sfec_ldctl_dispatch sfec_probe_group u_probe_group (
    .clk               (clk),
    .rst_n             (rst_n),
    .filled            (filled),
    .full              (full),
    .full_engine       (beat_engine),
    .full_bank         (beat_bank),
    .full_segments     (bank_count[beat_engine][beat_bank] + 3'd1),
    .full_capacity     (sfec_ld_pkg::capacity_of(bank_cmd[beat_engine][beat_bank].pack)),
    .full_z            (bank_cmd[beat_engine][beat_bank].z),
    .full_max_iter     (bank_cmd[beat_engine][beat_bank].max_iter),
    .close_incompatible(close_incompatible),
    .close_hold        (close_hold),
    .open_engine       (open_engine),
    .open_bank         (open_bank),
    .open_segments     (open_count),
    .open_capacity     (sfec_ld_pkg::capacity_of(open_pack)),
    .open_z            (bank_cmd[open_engine][open_bank].z),
    .open_max_iter     (bank_cmd[open_engine][open_bank].max_iter)
);
