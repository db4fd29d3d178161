// Code-block commands from the planner to rate recovery, in job order.
interface sfec_cb_if
  import sfec_pkg::*;
();
  logic    valid;
  logic    ready;
  cb_cmd_t cmd;

  modport source(output valid, input ready, output cmd);
  modport sink(input valid, output ready, input cmd);
  modport monitor(input valid, input ready, input cmd);
endinterface
