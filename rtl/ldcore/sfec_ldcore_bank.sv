// One LLR and APP bank of an engine, 32-lane groups of all columns.
module sfec_ldcore_bank
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter  int unsigned Lanes  = NumLanes,
    localparam int unsigned Groups = Lanes / GroupLanes
) (
    input  logic                         clk,
    // LOAD
    input  logic                         load_we,
    input  logic       [ColumnWidth-1:0] load_column,
    input  logic       [ GroupWidth-1:0] load_group,
    input  llr_group_t                   load_llr,
    // ENGINE WRITE
    input  logic       [     Groups-1:0] write_groups,
    input  logic       [ColumnWidth-1:0] write_column,
    input  app_t       [      Lanes-1:0] write_data,
    // ENGINE READ
    input  logic                         read_enable,
    input  logic       [ColumnWidth-1:0] read_column,
    output app_t       [      Lanes-1:0] read_data
);

  localparam int unsigned GroupBits = GroupLanes * AppWidth;

  typedef app_t [GroupLanes-1:0] app_group_t;

  for (genvar group = 0; group < Groups; group++) begin : g_group
    localparam int unsigned First = unsigned'(group) * GroupLanes;
    localparam logic [GroupWidth-1:0] GroupIndex = GroupWidth'(unsigned'(group));

    logic                   we;
    logic [ColumnWidth-1:0] waddr;
    logic [  GroupBits-1:0] wdata;
    logic [  GroupBits-1:0] load_data;
    logic [  GroupBits-1:0] rdata;

    // Loads and engine writes never meet on one bank, so the load simply takes precedence.
    always_comb begin
      for (int unsigned lane = 0; lane < GroupLanes; lane++) begin
        load_data[lane*AppWidth+:AppWidth] = {
          {(AppWidth - LlrWidth) {load_llr[lane][LlrWidth-1]}}, load_llr[lane]
        };
      end
    end

    always_comb begin
      if (load_we && (load_group == GroupIndex)) begin
        we    = 1'b1;
        waddr = load_column;
        wdata = load_data;
      end else begin
        we    = write_groups[group];
        waddr = write_column;
        wdata = GroupBits'(write_data[First+:GroupLanes]);
      end
    end

    sfec_ram_1r1w #(
        .Width(GroupBits),
        .Depth(MaxColumns)
    ) u_ram (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (read_enable),
        .raddr(read_column),
        .rdata(rdata)
    );

    assign read_data[First+:GroupLanes] = app_group_t'(rdata);
  end

endmodule
