// Hard decisions of one decoded block, bits 0 to K'-1 of the block, 64 a beat, MSB first.
// Job and index are valid on every beat; iterations and converged with eop.
interface sfec_hd_if
  import sfec_pkg::*;
();
  logic                    valid;
  logic                    ready;
  logic                    sop;
  logic                    eop;
  logic [63:0]             data;  // bit 63 is the earliest; bits past K' are zero
  job_tag_t                job;
  logic [CbIndexWidth-1:0] index;
  logic [IterWidth-1:0]    iterations;
  logic                    converged;  // stopped early on syndrome and CRC

  modport source(
      output valid,
      input ready,
      output sop,
      output eop,
      output data,
      output job,
      output index,
      output iterations,
      output converged
  );

  modport sink(
      input valid,
      output ready,
      input sop,
      input eop,
      input data,
      input job,
      input index,
      input iterations,
      input converged
  );

  modport monitor(
      input valid,
      input ready,
      input sop,
      input eop,
      input data,
      input job,
      input index,
      input iterations,
      input converged
  );
endinterface
