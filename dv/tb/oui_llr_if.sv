// LLR AXI4-Stream port

interface oui_llr_if
  import oui_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                           tvalid;
  logic                           tready;
  logic [         LLR_DATA_W-1:0] tdata;
  logic [         LLR_USER_W-1:0] tuser;
  logic                           tlast;

  // record transfers
  logic [LLR_DATA_W+LLR_USER_W:0] xfer_q [$];

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) xfer_q.push_back({tlast, tuser, tdata});
  end

  // Mask the first edge, because it has no past and sees random power-up values.
  logic past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  // check outputs are known
  a_tvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("tvalid unknown");

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tuser, tlast}
  ))
  else $error("LLR beat unknown while tvalid is high");

  // check stalled beats are held
  a_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("tvalid dropped before the handshake");

  a_hold_payload :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      {tdata, tuser, tlast}
  ))
  else $error("LLR beat changed before the handshake");

  // check quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) past_valid && $past(!rst_n) |-> !tvalid)
  else $error("tvalid high in reset");

endinterface
