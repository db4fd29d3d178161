// Code-block LLRs in engine layout, one 32-lane group of one column a beat.
// The first beat of a block carries its command.
interface sfec_llr_if
  import sfec_pkg::*;
();
  logic                   valid;
  logic                   ready;
  logic                   sop;
  logic                   eop;
  cb_cmd_t                cmd;  // valid with sop
  logic [ColumnWidth-1:0] column;
  logic [GroupWidth-1:0]  group;
  llr_group_t             llr;

  modport source(
      output valid,
      input ready,
      output sop,
      output eop,
      output cmd,
      output column,
      output group,
      output llr
  );

  modport sink(
      input valid,
      output ready,
      input sop,
      input eop,
      input cmd,
      input column,
      input group,
      input llr
  );

  modport monitor(
      input valid,
      input ready,
      input sop,
      input eop,
      input cmd,
      input column,
      input group,
      input llr
  );
endinterface
