// Flat-port wrapper of sfec_ldrr for the C++ testbench.
module tb_ldrr
  import sfec_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          cb_valid,
    output logic                          cb_ready,
    input  logic [   $bits(cb_cmd_t)-1:0] cb_cmd,
    output logic                          req_valid,
    input  logic                          req_ready,
    output logic [     BeatAddrWidth-1:0] req_addr,
    output logic [     BurstLenWidth-1:0] req_len,
    input  logic                          rsp_valid,
    output logic                          rsp_ready,
    input  logic [         DataWidth-1:0] rsp_data,
    input  logic                          rsp_last,
    input  logic                          rsp_error,
    output logic                          llr_valid,
    input  logic                          llr_ready,
    output logic                          llr_sop,
    output logic                          llr_eop,
    output logic [   $bits(cb_cmd_t)-1:0] llr_cmd,
    output logic [       ColumnWidth-1:0] llr_column,
    output logic [        GroupWidth-1:0] llr_group,
    output logic [$bits(llr_group_t)-1:0] llr_data,
    output logic                          evt_valid,
    output logic [       JobTagWidth-1:0] evt_job,
    output logic [                   2:0] evt_code
);

  sfec_cb_if cb ();
  sfec_dma_rd_if llr_rd ();
  sfec_llr_if llr_out ();
  sfec_evt_if evt ();

  assign cb.valid = cb_valid;
  assign cb.cmd = cb_cmd;
  assign cb_ready = cb.ready;

  assign req_valid = llr_rd.req_valid;
  assign llr_rd.req_ready = req_ready;
  assign req_addr = llr_rd.req_addr;
  assign req_len = llr_rd.req_len;
  assign llr_rd.rsp_valid = rsp_valid;
  assign rsp_ready = llr_rd.rsp_ready;
  assign llr_rd.rsp_data = rsp_data;
  assign llr_rd.rsp_last = rsp_last;
  assign llr_rd.rsp_error = rsp_error;

  assign llr_valid = llr_out.valid;
  assign llr_out.ready = llr_ready;
  assign llr_sop = llr_out.sop;
  assign llr_eop = llr_out.eop;
  assign llr_cmd = llr_out.cmd;
  assign llr_column = llr_out.column;
  assign llr_group = llr_out.group;
  assign llr_data = $bits(llr_data)'(llr_out.llr);

  assign evt_valid = evt.valid;
  assign evt_job = evt.job;
  assign evt_code = evt.code;

  // Commands handed on at the start of accumulation are taken at once
  sfec_cb_if cb_next ();

  assign cb_next.ready = 1'b1;

  sfec_ldrr u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cb     (cb),
      .cb_next(cb_next),
      .llr_rd (llr_rd),
      .llr_out(llr_out),
      .evt    (evt)
  );

endmodule
