// Read-after-write and bank ownership rules of an engine datapath, bound into sfec_ldcore.
module sfec_ldcore_chk
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   load_valid,
    input logic                   load_bank,
    input logic                   decode_bank,
    input logic                   rd_valid,
    input logic                   rd_readout,
    input logic [ColumnWidth-1:0] rd_column,
    input logic                   rd_bypass,
    input logic [BypassWidth-1:0] rd_source,
    input logic                   wr_valid,
    input logic [ColumnWidth-1:0] wr_column,
    input logic                   hd_valid,
    input logic                   et_valid,
    input logic                   bank_write
);

  // A write reaches the bank four cycles after its command, so a read of the same column
  // must come at least five cycles later or take the value from the write path.
  localparam int unsigned WriteWindow = BypassDepth + 1;

  logic [WriteWindow-2:0] recent_valid;
  logic [WriteWindow-2:0][ColumnWidth-1:0] recent_column;
  logic [MaxColumns-1:0] outstanding;
  logic window_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else begin
      recent_valid <= {recent_valid[WriteWindow-3:0], wr_valid};
    end
  end

  always_ff @(posedge clk) begin
    recent_column[0] <= wr_column;
    for (int unsigned stage = 1; stage < WriteWindow - 1; stage++) begin
      recent_column[stage] <= recent_column[stage-1];
    end
  end

  always_comb begin
    window_hit = wr_valid && (wr_column == rd_column);
    for (int unsigned stage = 0; stage < WriteWindow - 1; stage++) begin
      if (recent_valid[stage] && (recent_column[stage] == rd_column)) begin
        window_hit = 1'b1;
      end
    end
  end

  // Every decode read of a column is followed by exactly one write of it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (wr_valid) begin
        outstanding[wr_column] <= 1'b0;
      end
      if (rd_valid && !rd_readout) begin
        outstanding[rd_column] <= 1'b1;
      end
    end
  end

  a_read_after_write_window :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_bypass |-> !window_hit)
  else $error("read of a column whose write has not reached the bank");

  a_bypass_names_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_bypass |-> !rd_readout && recent_valid[rd_source] &&
      (recent_column[rd_source] == rd_column))
  else $error("bypassed read names no write of its column in the window");

  a_read_of_pending_column :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !outstanding[rd_column])
  else $error("read of a column with a write still pending");

  a_write_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> outstanding[wr_column])
  else $error("write of a column that was not read");

  a_load_not_decode_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && (outstanding != '0) |-> load_bank != decode_bank)
  else $error("bank loaded while the engine decodes it");

  a_bank_write_commanded :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write == recent_valid[WriteWindow-2])
  else $error("bank write not four cycles after a write command");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {load_valid, rd_valid, wr_valid, hd_valid, et_valid}
  ))
  else $error("engine control is unknown");

endmodule

bind sfec_ldcore sfec_ldcore_chk u_ldcore_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .load_valid (eng.load_valid),
    .load_bank  (eng.load_bank),
    .decode_bank(eng.decode_bank),
    .rd_valid   (eng.rd_valid),
    .rd_readout (eng.rd_readout),
    .rd_column  (eng.rd_column),
    .rd_bypass  (eng.rd_bypass),
    .rd_source  (eng.rd_source),
    .wr_valid   (eng.wr_valid),
    .wr_column  (eng.wr_column),
    .hd_valid   (eng.hd_valid),
    .et_valid   (eng.et_valid),
    .bank_write (write_valid_4)
);
