// Status and control between the register file and the datapath units.
interface sfec_status_if
  import sfec_pkg::*;
();
  logic [NumEngines-1:0] engine_busy;
  logic                  blocks_done;  // one pulse per decoded code block
  logic                  poison_sticky;
  logic                  poison_clear;  // one-cycle pulse from a register write

  modport host(input engine_busy, input blocks_done, input poison_sticky, output poison_clear);
  modport harq(output poison_sticky, input poison_clear);
  modport engines(output engine_busy, output blocks_done);
endinterface
