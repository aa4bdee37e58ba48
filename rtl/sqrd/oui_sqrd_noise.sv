// Noise terms from the reciprocal square root of sigma squared

module oui_sqrd_noise
  import oui_sqrd_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic [ RS_M_W-1:0] i_m,
    input  logic [ RS_J_W-1:0] i_j,
    input  logic [ RS_Y_W-1:0] i_y,
    output logic               o_valid,
    output logic [SIGMA_W-1:0] o_sigma,
    output logic [ RS_Y_W-1:0] o_inv_m,
    output logic [INV_E_W-1:0] o_inv_e
);

  localparam int PROD_W = RS_M_W + RS_Y_W;

  logic               valid1;
  logic [ RS_J_W-1:0] j1;
  logic               valid2;
  logic [ RS_J_W-1:0] j2;
  logic [ PROD_W-1:0] y_square_r;
  logic [ PROD_W-1:0] m_y_r;
  logic               upper;
  logic               upper_r;
  logic [   PROD_W:0] inv_biased_r;
  logic [   PROD_W:0] sigma_biased_r;
  logic [   PROD_W:0] inv_round;
  logic [   PROD_W:0] sigma_round;
  logic               out_valid_r;
  logic [SIGMA_W-1:0] sigma_r;
  logic [ RS_Y_W-1:0] inv_m_r;
  logic [INV_E_W-1:0] inv_e_r;

  // carry the exponent along the three stages
  oui_delay #(
      .WIDTH(RS_J_W),
      .DEPTH(1)
  ) u_stage1_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data (i_j),
      .o_valid(valid1),
      .o_data (j1)
  );

  oui_delay #(
      .WIDTH(RS_J_W),
      .DEPTH(1)
  ) u_stage2_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid1),
      .i_data (j1),
      .o_valid(valid2),
      .o_data (j2)
  );

  // square the estimate and form the square root in stage 1
  always_ff @(posedge i_clk) begin
    y_square_r <= PROD_W'(i_y) * PROD_W'(i_y);
    m_y_r <= PROD_W'(i_m) * PROD_W'(i_y);
  end

  // Add the rounding biases in stage 2. 1/sigma^2 is normalized to a 16-bit mantissa.
  assign upper = |y_square_r[PROD_W-1:PROD_W-3];

  always_ff @(posedge i_clk) begin
    upper_r <= upper;
    inv_biased_r <= (PROD_W + 1)'(y_square_r)
                    + (upper ? (PROD_W + 1)'(1 << 13) : (PROD_W + 1)'(1 << 12));
    sigma_biased_r <= (PROD_W + 1)'(m_y_r) + ((PROD_W + 1)'(1) << (26 - int'(j1)));
  end

  // shift and clamp in stage 3
  assign inv_round   = upper_r ? inv_biased_r >> 14 : inv_biased_r >> 13;
  assign sigma_round = sigma_biased_r >> (27 - int'(j2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      sigma_r     <= '0;
      inv_m_r     <= '0;
      inv_e_r     <= '0;
    end else begin
      out_valid_r <= valid2;
      if (valid2) begin
        inv_m_r <= (inv_round > (PROD_W + 1)'({RS_Y_W{1'b1}})) ? {RS_Y_W{1'b1}}
                                                               : RS_Y_W'(inv_round);
        inv_e_r <= INV_E_W'(12 + 2 * int'(j2) + (upper_r ? 0 : 1));
        sigma_r <= (sigma_round > (PROD_W + 1)'({SIGMA_W{1'b1}})) ? {SIGMA_W{1'b1}}
                                                                  : SIGMA_W'(sigma_round);
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_sigma = sigma_r;
  assign o_inv_m = inv_m_r;
  assign o_inv_e = inv_e_r;

`ifndef SYNTHESIS
  // sigma squared is at most 32 bits, so the square root exponent stays below 16
  a_exponent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid1 |-> (j1 < RS_J_W'(16)));
`endif

endmodule
