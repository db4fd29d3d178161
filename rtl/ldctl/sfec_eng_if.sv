// Engine port between the LDPC controller and one LDPC datapath.
interface sfec_eng_if
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) ();
  // BANK LOAD
  logic                         load_valid;
  logic                         load_bank;
  logic       [ColumnWidth-1:0] load_column;
  logic       [ GroupWidth-1:0] load_group;
  llr_group_t                   load_llr;

  // DECODE SET-UP
  // Held for the whole decode of a bank.
  logic                         decode_bank;
  logic       [     ZWidth-1:0] z;
  pack_e                        pack;

  // CIRCULANT READ
  logic                         rd_valid;
  logic       [ColumnWidth-1:0] rd_column;
  logic       [ ShiftWidth-1:0] rd_shift;  // rotation of the value read
  logic       [  SlotWidth-1:0] rd_slot;
  logic       [DegreeWidth-1:0] rd_index;
  logic       [   RowWidth-1:0] rd_row;
  logic                         rd_first;  // first circulant of the layer
  logic                         rd_last;  // last circulant of the layer
  logic                         rd_fresh;  // first iteration, old messages are zero
  logic                         rd_readout;  // hard-decision read, no update
  logic                         rd_bypass;  // value of a write not yet in the bank
  logic       [BypassWidth-1:0] rd_source;  // that write's age, 0 for the cycle before

  // CIRCULANT WRITE-BACK
  logic                         wr_valid;
  logic       [ColumnWidth-1:0] wr_column;
  logic       [ ShiftWidth-1:0] wr_shift;  // rotation back to the bank, (Z - s) mod Z
  logic       [  SlotWidth-1:0] wr_slot;
  logic       [DegreeWidth-1:0] wr_index;
  logic                         wr_first;
  logic                         wr_last;
  logic       [MaxSegments-1:0] wr_segments;  // segments whose APP values this row updates

  // RESULTS
  logic                         hd_valid;
  logic       [      Lanes-1:0] hd;  // APP signs of the read-out column, lane order
  logic                         et_valid;
  logic       [MaxSegments-1:0] et_ok;  // row parity even and no APP sign changed

  modport ctl(
      output load_valid,
      output load_bank,
      output load_column,
      output load_group,
      output load_llr,
      output decode_bank,
      output z,
      output pack,
      output rd_valid,
      output rd_column,
      output rd_shift,
      output rd_slot,
      output rd_index,
      output rd_row,
      output rd_first,
      output rd_last,
      output rd_fresh,
      output rd_readout,
      output rd_bypass,
      output rd_source,
      output wr_valid,
      output wr_column,
      output wr_shift,
      output wr_slot,
      output wr_index,
      output wr_first,
      output wr_last,
      output wr_segments,
      input hd_valid,
      input hd,
      input et_valid,
      input et_ok
  );

  modport core(
      input load_valid,
      input load_bank,
      input load_column,
      input load_group,
      input load_llr,
      input decode_bank,
      input z,
      input pack,
      input rd_valid,
      input rd_column,
      input rd_shift,
      input rd_slot,
      input rd_index,
      input rd_row,
      input rd_first,
      input rd_last,
      input rd_fresh,
      input rd_readout,
      input rd_bypass,
      input rd_source,
      input wr_valid,
      input wr_column,
      input wr_shift,
      input wr_slot,
      input wr_index,
      input wr_first,
      input wr_last,
      input wr_segments,
      output hd_valid,
      output hd,
      output et_valid,
      output et_ok
  );

  modport monitor(
      input load_valid,
      input load_bank,
      input load_column,
      input load_group,
      input load_llr,
      input decode_bank,
      input z,
      input pack,
      input rd_valid,
      input rd_column,
      input rd_shift,
      input rd_slot,
      input rd_index,
      input rd_row,
      input rd_first,
      input rd_last,
      input rd_fresh,
      input rd_readout,
      input rd_bypass,
      input rd_source,
      input wr_valid,
      input wr_column,
      input wr_shift,
      input wr_slot,
      input wr_index,
      input wr_first,
      input wr_last,
      input wr_segments,
      input hd_valid,
      input hd,
      input et_valid,
      input et_ok
  );
endinterface
