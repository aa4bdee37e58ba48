// Detector credit reference

module oui_credit_ref
  import oui_pkg::*;
#(
    localparam int NSS_CNT_W = NSS_W + 1,
    localparam int OWED_W    = CREDIT_W + 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_enter,
    input  logic [NSS_CNT_W-1:0] i_nss,
    input  logic                 i_credit_ret,
    output logic                 o_armed,
    output logic [   OWED_W-1:0] o_owed
);

  logic              armed_r;
  logic [OWED_W-1:0] owed_r;

  // Hold every check off until the first reset. The register starts low in formal and in
  // simulation, whatever the power-up state of the design.
  // verilator lint_off MULTIDRIVEN
  initial armed_r = 1'b0;
  always_ff @(posedge i_clk) armed_r <= armed_r || !i_rst_n;
  // verilator lint_on MULTIDRIVEN

  // count beats claimed by the detector and not yet returned by the buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) owed_r <= '0;
    else owed_r <= owed_r + (i_enter ? OWED_W'(i_nss) : '0) - OWED_W'(i_credit_ret);
  end

  assign o_armed = armed_r;
  assign o_owed  = owed_r;

endmodule
