// Interference cancellation stage of one layer

module oui_det_sic
  import oui_pkg::*;
  import oui_det_pkg::*;
#(
    parameter int CARRY = MAX_STREAMS - 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_enable,
    input  logic        [STREAM_W-1:0] i_layer,
    input  mod_e                       i_modu,
    input  logic                       i_valid,
    input  logic        [STREAM_W-1:0] i_row,
    input  logic signed [     V_W-1:0] i_v_re,
    input  logic signed [     V_W-1:0] i_v_im,
    input  logic        [     D_W-1:0] i_d,
    input  det_coefs_t                 i_coefficients,
    output logic                       o_valid,
    output logic        [STREAM_W-1:0] o_row,
    output logic signed [     V_W-1:0] o_v_re,
    output logic signed [     V_W-1:0] o_v_im,
    output logic        [     D_W-1:0] o_d,
    output det_coefs_t                 o_coefficients
);

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic signed [3:0] decision_t;

  localparam logic signed [CANCEL_W-1:0] V_MAX = CANCEL_W'((1 << (V_W - 1)) - 1);
  localparam logic signed [CANCEL_W-1:0] V_MIN = -CANCEL_W'(1 << (V_W - 1));

  // stage 1, magnitudes of the own row and the coefficient of this layer
  logic                       own_r;
  logic        [   MAG_W-1:0] magnitude_re_r;
  logic        [   MAG_W-1:0] magnitude_im_r;
  logic                       negative_re_r;
  logic                       negative_im_r;
  level_t                     d2_r;
  level_t                     d4_r;
  level_t                     d6_r;
  det_coef_t                  coefficient_r;

  // stage 2, decision of the own row and products for the other rows
  decision_t                  decision_re_r;
  decision_t                  decision_im_r;
  decision_t                  decision_re_nxt;
  decision_t                  decision_im_nxt;
  logic signed [  TERM_W-1:0] re_by_re_r;
  logic signed [  TERM_W-1:0] im_by_im_r;
  logic signed [  TERM_W-1:0] re_by_im_r;
  logic signed [  TERM_W-1:0] im_by_re_r;

  // stage 3, cancellation term
  logic signed [     V_W-1:0] v_re_3;
  logic signed [     V_W-1:0] v_im_3;
  logic signed [CANCEL_W-1:0] term_re_r;
  logic signed [CANCEL_W-1:0] term_im_r;

  // stage 4, cancelled row
  logic signed [CANCEL_W-1:0] difference_re;
  logic signed [CANCEL_W-1:0] difference_im;
  logic signed [     V_W-1:0] v_re_4_r;
  logic signed [     V_W-1:0] v_im_4_r;

  // level magnitude of one axis
  function automatic decision_t level(mod_e modu, logic above2, logic above4, logic above6,
                                      logic negative);
    logic [2:0] magnitude;
    case (modu)
      MOD_QAM16: magnitude = above2 ? 3'd3 : 3'd1;
      MOD_QAM64: magnitude = above6 ? 3'd7 : above4 ? 3'd5 : above2 ? 3'd3 : 3'd1;
      default:   magnitude = 3'd1;
    endcase
    return negative ? -decision_t'({1'b0, magnitude}) : decision_t'({1'b0, magnitude});
  endfunction

  // carry the row and its level spacing past the stage
  oui_delay #(
      .WIDTH(STREAM_W + D_W),
      .DEPTH(SIC_STAGE_LAT)
  ) u_row_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data ({i_row, i_d}),
      .o_valid(o_valid),
      .o_data ({o_row, o_d})
  );

  // carry the coefficients that later stages can still use
  if (CARRY > 0) begin : g_carry
    oui_delay #(
        .WIDTH(CARRY * $bits(det_coef_t)),
        .DEPTH(SIC_STAGE_LAT)
    ) u_coefficient_delay (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(1'b0),
        .i_data (i_coefficients[CARRY:1]),
        .o_valid(),
        .o_data (o_coefficients[CARRY:1])
    );
  end

  for (genvar j = CARRY + 1; j < MAX_STREAMS; j++) begin : g_drop
    assign o_coefficients[j] = '0;
  end

  // hold the row until the cancellation term is ready
  oui_delay #(
      .WIDTH(2 * V_W),
      .DEPTH(SIC_STAGE_LAT - 1)
  ) u_v_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data ({i_v_re, i_v_im}),
      .o_valid(),
      .o_data ({v_re_3, v_im_3})
  );

  // take the magnitudes and the breakpoints of the own row
  always_ff @(posedge i_clk) begin
    own_r          <= i_valid && i_enable && (i_row == i_layer);
    negative_re_r  <= (i_v_re < 0);
    negative_im_r  <= (i_v_im < 0);
    magnitude_re_r <= (i_v_re < 0) ? MAG_W'(-i_v_re) : MAG_W'(i_v_re);
    magnitude_im_r <= (i_v_im < 0) ? MAG_W'(-i_v_im) : MAG_W'(i_v_im);
    d2_r           <= level_t'(i_d) << 1;
    d4_r           <= level_t'(i_d) << 2;
    d6_r           <= (level_t'(i_d) << 2) + (level_t'(i_d) << 1);
    coefficient_r  <= (i_enable && (i_layer != '0)) ? i_coefficients[i_layer] : '0;
  end

  // decide the own row and hold the decision for the rows below it
  assign decision_re_nxt = level(
      i_modu,
      level_t'(magnitude_re_r) > d2_r,
      level_t'(magnitude_re_r) > d4_r,
      level_t'(magnitude_re_r) > d6_r,
      negative_re_r
  );
  assign decision_im_nxt = (i_modu == MOD_BPSK) ? decision_t'(0) : level(
      i_modu,
      level_t'(magnitude_im_r) > d2_r,
      level_t'(magnitude_im_r) > d4_r,
      level_t'(magnitude_im_r) > d6_r,
      negative_im_r
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_re_r <= '0;
      decision_im_r <= '0;
    end else if (own_r) begin
      decision_re_r <= decision_re_nxt;
      decision_im_r <= decision_im_nxt;
    end
  end

  // multiply the coefficient by the decided levels
  always_ff @(posedge i_clk) begin
    re_by_re_r <= coefficient_r.re * decision_re_r;
    im_by_im_r <= coefficient_r.im * decision_im_r;
    re_by_im_r <= coefficient_r.re * decision_im_r;
    im_by_re_r <= coefficient_r.im * decision_re_r;
  end

  // form the complex cancellation term
  always_ff @(posedge i_clk) begin
    term_re_r <= CANCEL_W'(re_by_re_r) - CANCEL_W'(im_by_im_r);
    term_im_r <= CANCEL_W'(re_by_im_r) + CANCEL_W'(im_by_re_r);
  end

  // cancel and saturate
  assign difference_re = CANCEL_W'(v_re_3) - term_re_r;
  assign difference_im = CANCEL_W'(v_im_3) - term_im_r;

  always_ff @(posedge i_clk) begin
    if (difference_re > V_MAX) v_re_4_r <= V_W'(V_MAX);
    else if (difference_re < V_MIN) v_re_4_r <= V_W'(V_MIN);
    else v_re_4_r <= V_W'(difference_re);
    if (difference_im > V_MAX) v_im_4_r <= V_W'(V_MAX);
    else if (difference_im < V_MIN) v_im_4_r <= V_W'(V_MIN);
    else v_im_4_r <= V_W'(difference_im);
  end

  assign o_v_re = v_re_4_r;
  assign o_v_im = v_im_4_r;

endmodule
