// Valid and payload of a ready/valid channel hold until the transfer.
module sfec_chk_handshake #(
    parameter int unsigned Width = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [Width-1:0] payload
);

  property p_valid_held;
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_payload_stable;
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
        payload
    );
  endproperty

  property p_valid_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        valid
    );
  endproperty

  a_valid_held :
  assert property (p_valid_held)
  else $error("valid dropped before ready");

  a_payload_stable :
  assert property (p_payload_stable)
  else $error("payload changed before ready");

  a_valid_known :
  assert property (p_valid_known)
  else $error("valid is unknown");

endmodule
