// Fetched descriptors from the host to one ring's pipeline, in ring order.
interface sfec_desc_if
  import sfec_pkg::*;
();
  logic        valid;
  logic        ready;
  beat_t       desc;
  ring_index_t index;
  logic        fetch_error;  // the fetch failed and desc is zero

  modport source(output valid, input ready, output desc, output index, output fetch_error);
  modport sink(input valid, output ready, input desc, input index, input fetch_error);
  modport monitor(input valid, input ready, input desc, input index, input fetch_error);
endinterface
