// Handshake, ownership and write-ordering rules of the LDPC encoder.
module sfec_ldenc_chk
  import sfec_pkg::*;
  import sfec_ldenc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    // PORTS
    input logic                   cmd_valid,
    input logic                   cmd_ready,
    input logic                   done_valid,
    input logic                   done_ready,
    input logic                   done_error,
    input logic                   aw_valid,
    input logic                   w_valid,
    input logic                   b_valid,
    // INTERNAL STATE
    input logic                   cmd_first,
    input logic                   load_busy,
    input logic                   load_ptr,
    input logic                   code_busy,
    input logic                   code_ptr,
    input logic                   ser_busy,
    input logic                   ser_ptr,
    input logic [            1:0] bank_free,
    input logic                   ser_linear,
    input logic                   out_busy,
    input logic                   out_linear,
    input logic [            1:0] linear_full,
    input logic [            1:0] held_write,      // odd and even write registers
    input logic [HalfAddrWidth:0] held_even_addr,
    input logic [HalfAddrWidth:0] held_odd_addr,
    input logic                   response_ready,
    input logic                   bank0_held,      // falling-edge write data still current
    input logic                   bank1_held
);

  localparam int unsigned CountWidth = 16;

  // HANDSHAKES
  sfec_chk_handshake #(
      .Width(1)
  ) u_done_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (done_valid),
      .ready  (done_ready),
      .payload(done_error)
  );

  // RESET
  // Only the block's ports are gated with rst_n, so a unit's valids are low from the
  // cycle after a reset cycle, once the flops behind them have cleared.
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !done_valid && !aw_valid && !w_valid)
  else $error("an encoder output is valid after a reset cycle");

  // BANK OWNERSHIP
  // The loader, the parity stage and the serializer never hold the same codeword bank.
  a_code_ser_apart :
  assert property (@(posedge clk) disable iff (!rst_n) code_busy && ser_busy |-> code_ptr != ser_ptr)
  else $error("parity stage and serializer share a bank");

  a_load_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_busy |-> bank_free[load_ptr] && !(code_busy && code_ptr == load_ptr) &&
      !(ser_busy && ser_ptr == load_ptr))
  else $error("the loader writes a bank it does not own");

  a_ser_linear_free :
  assert property (@(posedge clk) disable iff (!rst_n) ser_busy |-> !linear_full[ser_linear])
  else $error("the serializer writes a linear buffer that is still full");

  a_out_linear_full :
  assert property (@(posedge clk) disable iff (!rst_n) out_busy |-> linear_full[out_linear])
  else $error("the output stage reads a linear buffer that is not full");

  // A write held for a cycle ahead of the linear buffer reaches the RAM before the output
  // stage is given the buffer.
  logic held_even_upper;
  logic held_odd_upper;

  assign held_even_upper = (held_even_addr >= (HalfAddrWidth + 1)'(LinearHalfWords));
  assign held_odd_upper  = (held_odd_addr >= (HalfAddrWidth + 1)'(LinearHalfWords));

  a_held_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!held_write[0] || !linear_full[held_even_upper]) &&
      (!held_write[1] || !linear_full[held_odd_upper]))
  else $error("a linear buffer was handed to the output stage with a write still held");

  // The falling-edge write data of a bank must still be current at the rising edge that
  // writes it.
  a_bank_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) bank0_held && bank1_held)
  else $error("codeword bank write data changed after the falling edge");

  a_response_room :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> response_ready)
  else $error("a B response found the response queue full");

  // JOB ENDS
  // One job end per job, never ahead of the job's first block.
  logic [CountWidth-1:0] jobs_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_open_q <= '0;
    end else begin
      jobs_open_q <= jobs_open_q + CountWidth'(cmd_valid && cmd_ready && cmd_first) -
          CountWidth'(done_valid && done_ready);
    end
  end

  a_done_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> jobs_open_q != '0)
  else $error("a job end without an open job");

endmodule

bind sfec_ldenc sfec_ldenc_chk u_ldenc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_valid     (enc.cmd_valid),
    .cmd_ready     (enc.cmd_ready),
    .done_valid    (enc.done_valid),
    .done_ready    (enc.done_ready),
    .done_error    (enc.done_error),
    .aw_valid      (coded_wr.aw_valid),
    .w_valid       (coded_wr.w_valid),
    .b_valid       (coded_wr.b_valid),
    .cmd_first     (enc.cmd.first),
    .load_busy     (u_load.busy_q),
    .load_ptr      (load_ptr_q),
    .code_busy     (code_busy_q),
    .code_ptr      (code_ptr_q),
    .ser_busy      (ser_busy_q),
    .ser_ptr       (ser_ptr_q),
    .bank_free     ({bank_state_q[1] == BANK_FREE, bank_state_q[0] == BANK_FREE}),
    .ser_linear    (ser_linear_q),
    .out_busy      (out_busy_q),
    .out_linear    (out_linear_q),
    .linear_full   (linear_full_q),
    .held_write    ({odd_write_q.enable, even_write_q.enable}),
    .held_even_addr(even_write_q.address),
    .held_odd_addr (odd_write_q.address),
    .response_ready(u_wr.response_ready),
    .bank0_held    (!(g_bank[0].en && g_bank[0].we) || g_bank[0].wdata_q == g_bank[0].wdata),
    .bank1_held    (!(g_bank[1].en && g_bank[1].we) || g_bank[1].wdata_q == g_bank[1].wdata)
);

bind sfec_ldenc sfec_dma_client_wr_chk u_coded_wr_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .aw_valid(coded_wr.aw_valid),
    .aw_ready(coded_wr.aw_ready),
    .aw_addr (coded_wr.aw_addr),
    .aw_len  (coded_wr.aw_len),
    .aw_tag  (coded_wr.aw_tag),
    .w_valid (coded_wr.w_valid),
    .w_ready (coded_wr.w_ready),
    .w_data  (coded_wr.w_data),
    .w_strb  (coded_wr.w_strb),
    .w_last  (coded_wr.w_last),
    .b_valid (coded_wr.b_valid)
);
