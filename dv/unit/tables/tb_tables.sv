// Prints every entry of the constant-table package for comparison against py3gpp.
module tb_tables;
  import sfec_pkg::*;
  import sfec_tables_pkg::*;

  initial begin
    $display("COUNT lifting %0d", NumLiftingSizes);
    for (int index = 0; index < NumLiftingSizes; index++) begin
      $display("Z %0d %0d %0d", index, LiftingSize[index], LiftingSet[index]);
    end

    for (int rv = 0; rv < 4; rv++) begin
      $display("RV 1 %0d %0d", rv, Bg1RvStart[rv]);
      $display("RV 2 %0d %0d", rv, Bg2RvStart[rv]);
    end

    $display("COUNT bg1 %0d", Bg1Entries);
    for (int index = 0; index < Bg1Entries; index++) begin
      $write("BG 1 %0d %0d", index, Bg1Entry[index].column);
      for (int set = 0; set < NumSets; set++) $write(" %0d", Bg1Entry[index].shift[set]);
      $write("\n");
    end
    for (int row = 0; row <= Bg1Rows; row++) $display("START 1 %0d %0d", row, Bg1RowStart[row]);
    for (int row = 0; row < Bg1Rows; row++) $display("DEGREE 1 %0d %0d", row, Bg1RowDegree[row]);

    $display("COUNT bg2 %0d", Bg2Entries);
    for (int index = 0; index < Bg2Entries; index++) begin
      $write("BG 2 %0d %0d", index, Bg2Entry[index].column);
      for (int set = 0; set < NumSets; set++) $write(" %0d", Bg2Entry[index].shift[set]);
      $write("\n");
    end
    for (int row = 0; row <= Bg2Rows; row++) $display("START 2 %0d %0d", row, Bg2RowStart[row]);
    for (int row = 0; row < Bg2Rows; row++) $display("DEGREE 2 %0d %0d", row, Bg2RowDegree[row]);

    $display("COUNT reliability %0d", PolarMaxN);
    for (int index = 0; index < PolarMaxN; index++) begin
      $display("REL %0d %0d", index, PolarReliability[index]);
    end
    for (int index = 0; index < 32; index++) begin
      $display("SUB %0d %0d", index, SubblockPattern[index]);
    end
    $display("COUNT crc_interleave %0d", CrcInterleaveMax);
    for (int index = 0; index < CrcInterleaveMax; index++) begin
      $display("CRCIL %0d %0d", index, CrcInterleavePattern[index]);
    end
    $finish;
  end

endmodule
