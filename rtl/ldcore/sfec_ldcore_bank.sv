// One LLR and APP bank of an engine, 32-lane groups of all columns.
module sfec_ldcore_bank
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter  int unsigned Lanes  = NumLanes,
    localparam int unsigned Groups = Lanes / GroupLanes
) (
    input  logic                         clk,
    input  logic                         rst_n,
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

    logic                   write_enable;
    logic [ColumnWidth-1:0] write_address;
    logic [  GroupBits-1:0] group_write_data;
    logic [  GroupBits-1:0] load_data;
    logic [  GroupBits-1:0] group_read_data;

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
        write_enable     = 1'b1;
        write_address    = load_column;
        group_write_data = load_data;
      end else begin
        write_enable     = write_groups[group];
        write_address    = write_column;
        group_write_data = GroupBits'(write_data[First+:GroupLanes]);
      end
    end

    sfec_ram_1r1w_group #(
        .Width(GroupBits),
        .Depth(MaxColumns)
    ) u_ram (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (group_write_data),
        .read_enable  (read_enable),
        .read_address (read_column),
        .read_data    (group_read_data)
    );

    assign read_data[First+:GroupLanes] = app_group_t'(group_read_data);
  end

endmodule
