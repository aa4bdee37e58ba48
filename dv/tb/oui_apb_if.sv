// APB4 port

interface oui_apb_if (
    input logic clk,
    input logic rst_n
);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // record completed accesses
  logic [32:0] done_q  [$];

  always @(posedge clk) begin
    if (rst_n && psel && penable && pready) done_q.push_back({pslverr, prdata});
  end

  // Mask the first edge, because it has no past and sees random power-up values.
  logic past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  // check the requester protocol
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else $error("APB access changed while waiting");

  // check the completer response
  a_pready_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(
      {pready, pslverr}
  ))
  else $error("pready or pslverr unknown in an access phase");

  a_prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && pready && !pwrite && !pslverr |-> !$isunknown(
      prdata
  ))
  else $error("prdata unknown on a completed read");

  a_pready_in_reset :
  assert property (@(posedge clk) past_valid && $past(!rst_n) |-> !pready)
  else $error("pready high in reset");

endinterface
