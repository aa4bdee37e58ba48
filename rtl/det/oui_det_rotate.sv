// Exponent alignment and phase rotation

module oui_det_rotate
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic signed [   Z_W-1:0] i_z_re,
    input  logic signed [   Z_W-1:0] i_z_im,
    input  logic signed [DIFF_W-1:0] i_exponent_difference,
    input  logic signed [  SC_W-1:0] i_cos,
    input  logic signed [  SC_W-1:0] i_sin,
    output logic                     o_valid,
    output logic signed [   V_W-1:0] o_v_re,
    output logic signed [   V_W-1:0] o_v_im
);

  // wide enough for z shifted up by 15
  localparam int SHIFTED_W = Z_W + (1 << (DIFF_W - 1));
  localparam logic signed [SHIFTED_W-1:0] ZA_MAX = SHIFTED_W'((1 << (ZA_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] ZA_MIN = -SHIFTED_W'(1 << (ZA_W - 1));
  localparam int PRODUCT_W = ZA_W + SC_W;

  logic        [  ROT_LAT-1:0] valid_r;

  logic                        shift_up_r;
  logic signed [SHIFTED_W-1:0] shifted_re_r;
  logic signed [SHIFTED_W-1:0] shifted_im_r;
  logic signed [     ZA_W-1:0] za_re_r;
  logic signed [     ZA_W-1:0] za_im_r;
  logic signed [PRODUCT_W-1:0] re_cos;
  logic signed [PRODUCT_W-1:0] im_sin;
  logic signed [PRODUCT_W-1:0] re_sin;
  logic signed [PRODUCT_W-1:0] im_cos;
  logic signed [    ROT_W-1:0] rotated_re_r;
  logic signed [    ROT_W-1:0] rotated_im_r;
  logic signed [    ROT_W-1:0] rounded_re;
  logic signed [    ROT_W-1:0] rounded_im;
  logic signed [      V_W-1:0] v_re_r;
  logic signed [      V_W-1:0] v_im_r;
  logic        [   DIFF_W-2:0] down_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[ROT_LAT-2:0], i_valid};
  end

  // shift up, or down by one less than needed to keep the rounding bit
  assign down_shift = (DIFF_W - 1)'(-i_exponent_difference - DIFF_W'(1));

  always_ff @(posedge i_clk) begin
    shift_up_r <= (i_exponent_difference >= 0);
    if (i_exponent_difference >= 0) begin
      shifted_re_r <= SHIFTED_W'(i_z_re) <<< $unsigned(i_exponent_difference);
      shifted_im_r <= SHIFTED_W'(i_z_im) <<< $unsigned(i_exponent_difference);
    end else begin
      shifted_re_r <= SHIFTED_W'(i_z_re) >>> down_shift;
      shifted_im_r <= SHIFTED_W'(i_z_im) >>> down_shift;
    end
  end

  // saturate the upward shift, round the downward one
  always_ff @(posedge i_clk) begin
    if (shift_up_r) begin
      if (shifted_re_r > ZA_MAX) za_re_r <= ZA_W'(ZA_MAX);
      else if (shifted_re_r < ZA_MIN) za_re_r <= ZA_W'(ZA_MIN);
      else za_re_r <= ZA_W'(shifted_re_r);
      if (shifted_im_r > ZA_MAX) za_im_r <= ZA_W'(ZA_MAX);
      else if (shifted_im_r < ZA_MIN) za_im_r <= ZA_W'(ZA_MIN);
      else za_im_r <= ZA_W'(shifted_im_r);
    end else begin
      za_re_r <= ZA_W'((shifted_re_r + SHIFTED_W'(1)) >>> 1);
      za_im_r <= ZA_W'((shifted_im_r + SHIFTED_W'(1)) >>> 1);
    end
  end

  // multiply by the cosine and sine of the tone phase
  oui_det_wide_mul #(
      .A_W(ZA_W),
      .B_W(SC_W)
  ) u_re_cos (
      .i_clk(i_clk),
      .i_a  (za_re_r),
      .i_b  (i_cos),
      .o_p  (re_cos)
  );

  oui_det_wide_mul #(
      .A_W(ZA_W),
      .B_W(SC_W)
  ) u_im_sin (
      .i_clk(i_clk),
      .i_a  (za_im_r),
      .i_b  (i_sin),
      .o_p  (im_sin)
  );

  oui_det_wide_mul #(
      .A_W(ZA_W),
      .B_W(SC_W)
  ) u_re_sin (
      .i_clk(i_clk),
      .i_a  (za_re_r),
      .i_b  (i_sin),
      .o_p  (re_sin)
  );

  oui_det_wide_mul #(
      .A_W(ZA_W),
      .B_W(SC_W)
  ) u_im_cos (
      .i_clk(i_clk),
      .i_a  (za_im_r),
      .i_b  (i_cos),
      .o_p  (im_cos)
  );

  // rotate by the conjugate of the tone phase
  always_ff @(posedge i_clk) begin
    rotated_re_r <= ROT_W'(re_cos) + ROT_W'(im_sin);
    rotated_im_r <= ROT_W'(im_cos) - ROT_W'(re_sin);
  end

  // round away the sine fraction
  assign rounded_re = (rotated_re_r + ROT_W'(1 << (SC_FRAC - 1))) >>> SC_FRAC;
  assign rounded_im = (rotated_im_r + ROT_W'(1 << (SC_FRAC - 1))) >>> SC_FRAC;

  always_ff @(posedge i_clk) begin
    v_re_r <= V_W'(rounded_re);
    v_im_r <= V_W'(rounded_im);
  end

  assign o_valid = valid_r[ROT_LAT-1];
  assign o_v_re  = v_re_r;
  assign o_v_im  = v_im_r;

`ifndef SYNTHESIS
  // a rotation never grows past the width of v
  a_rotation_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[ROT_LAT-2] |-> (rounded_re == ROT_W'(V_W'(rounded_re)))
                 && (rounded_im == ROT_W'(V_W'(rounded_im))));
`endif

endmodule
