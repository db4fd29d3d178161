// Job events towards the TB table. Always accepted.
interface sfec_evt_if
  import sfec_pkg::*;
();
  logic       valid;
  job_tag_t   job;
  job_event_e code;

  modport source(output valid, output job, output code);
  modport sink(input valid, input job, input code);
endinterface
