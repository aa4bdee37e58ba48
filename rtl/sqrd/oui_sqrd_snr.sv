// LLR weight of a layer

module oui_sqrd_snr
  import oui_pkg::*;
  import oui_sqrd_pkg::*;
(
    input  logic              i_clk,
    input  logic [   R_W-1:0] i_r_diag,
    input  logic [RS_Y_W-1:0] i_inv_m,
    output logic [ SNR_W-1:0] o_snr
);

  localparam int PRODUCT_W = R_W + RS_Y_W;

  logic [PRODUCT_W-1:0] product;
  logic [  PRODUCT_W:0] rounded;
  logic [    SNR_W-1:0] snr_r;

  // form r_diag inv_m over two stages
  oui_sqrd_mul #(
      .A_W(R_W),
      .B_W(RS_Y_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_product (
      .i_clk(i_clk),
      .i_a  (i_r_diag),
      .i_b  (i_inv_m),
      .o_p  (product)
  );

  // round by 17 bits and clamp
  assign rounded = ((PRODUCT_W + 1)'(product) + (PRODUCT_W + 1)'(1 << 16)) >> 17;

  always_ff @(posedge i_clk) begin
    snr_r <= (rounded > (PRODUCT_W + 1)'({SNR_W{1'b1}})) ? {SNR_W{1'b1}} : SNR_W'(rounded);
  end

  assign o_snr = snr_r;

endmodule
