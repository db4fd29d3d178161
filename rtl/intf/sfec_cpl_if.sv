// Completion records from one ring's pipeline to the host, in ring order.
interface sfec_cpl_if
  import sfec_pkg::*;
();
  logic        valid;
  logic        ready;
  cpl_record_t record;

  modport source(output valid, input ready, output record);
  modport sink(input valid, output ready, input record);
  modport monitor(input valid, input ready, input record);
endinterface
