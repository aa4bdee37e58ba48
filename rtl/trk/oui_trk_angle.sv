// Correlation angle

module oui_trk_angle
  import oui_pkg::*;
  import oui_trk_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [  ACC_W-1:0] i_re,
    input  logic signed [  ACC_W-1:0] i_im,
    output logic                      o_valid,
    output logic signed [ANGLE_W-1:0] o_angle
);

  logic                       lead_valid_r;
  logic signed [   ACC_W-1:0] lead_re_r;
  logic signed [   ACC_W-1:0] lead_im_r;
  logic        [ SHIFT_W-1:0] lead_shift_r;
  logic        [ SHIFT_W-1:0] lead_shift;
  logic        [   ACC_W-2:0] differs;

  logic                       normalized_valid_r;
  logic signed [CORDIC_W-1:0] normalized_re_r;
  logic signed [CORDIC_W-1:0] normalized_im_r;
  logic signed [   ACC_W-1:0] shifted_re;
  logic signed [   ACC_W-1:0] shifted_im;

  logic        [  CORDIC_W:0] cordic_magnitude;

  // find the sign bits shared by both parts
  assign differs = (i_re[ACC_W-2:0] ^ {(ACC_W - 1) {i_re[ACC_W-1]}})
                 | (i_im[ACC_W-2:0] ^ {(ACC_W - 1) {i_im[ACC_W-1]}});

  always_comb begin
    lead_shift = SHIFT_W'(ACC_W - 1);
    for (int b = 0; b < ACC_W - 1; b++) begin
      if (differs[b]) lead_shift = SHIFT_W'(ACC_W - 2 - b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_valid_r <= 1'b0;
      normalized_valid_r <= 1'b0;
    end else begin
      lead_valid_r <= i_valid;
      normalized_valid_r <= lead_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lead_re_r    <= i_re;
    lead_im_r    <= i_im;
    lead_shift_r <= lead_shift;
  end

  // shift up and keep the top bits
  assign shifted_re = lead_re_r <<< lead_shift_r;
  assign shifted_im = lead_im_r <<< lead_shift_r;

  always_ff @(posedge i_clk) begin
    normalized_re_r <= shifted_re[ACC_W-1-:CORDIC_W];
    normalized_im_r <= shifted_im[ACC_W-1-:CORDIC_W];
  end

  // take the angle
  oui_cordic #(
      .IN_W   (CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (CORDIC_ITER)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(normalized_valid_r),
      .i_re   (normalized_re_r),
      .i_im   (normalized_im_r),
      .o_valid(o_valid),
      .o_angle(o_angle),
      .o_mag  (cordic_magnitude)
  );

  // the fit weighs every pilot alike, so the magnitude is not used
  logic unused_magnitude;
  assign unused_magnitude = ^cordic_magnitude;

`ifndef SYNTHESIS
  // the shifted value keeps its sign
  a_normalized_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lead_valid_r |-> (shifted_re[ACC_W-1] == lead_re_r[ACC_W-1])
                    && (shifted_im[ACC_W-1] == lead_im_r[ACC_W-1]));
`endif

endmodule
