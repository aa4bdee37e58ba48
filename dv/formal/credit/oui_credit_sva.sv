// Detector credit concurrent assertions

module oui_credit_sva
  import oui_pkg::*;
#(
    localparam int NSS_CNT_W = NSS_W + 1,
    localparam int OWED_W    = CREDIT_W + 1
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_enter,
    input logic [NSS_CNT_W-1:0] i_nss,
    input logic [ CREDIT_W-1:0] i_credit,
    input logic                 i_credit_ret,
    input logic                 i_armed,
    input logic [   OWED_W-1:0] i_owed
);

  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_armed);

  // credit counts every beat
  a_credit_sum :
  assert property ((OWED_W'(i_credit) + i_owed) == OWED_W'(LLR_BUF_DEPTH));
  a_credit_max :
  assert property (i_credit <= CREDIT_W'(LLR_BUF_DEPTH));
  a_credit_entry :
  assert property (i_enter |-> (i_credit >= CREDIT_W'(i_nss)));
  a_credit_both :
  assert property (i_rst_n && i_enter && i_credit_ret |=> (i_credit == $past(
      i_credit
  ) - CREDIT_W'($past(
      i_nss
  )) + 1'b1));

endmodule
