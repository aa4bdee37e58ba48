// Tracked phase per tone

module oui_det_phase
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  logic signed [TONE_NUM_W-1:0] i_tone,
    input  logic signed [   ANGLE_W-1:0] i_phase,
    input  logic signed [   ANGLE_W-1:0] i_slope,
    output logic                         o_valid,
    output logic signed [      SC_W-1:0] o_cos,
    output logic signed [      SC_W-1:0] o_sin
);

  logic                           step_valid_r;
  logic signed [SLOPE_PROD_W-1:0] step_r;
  logic                           theta_valid_r;
  logic        [     ANGLE_W-1:0] theta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r  <= 1'b0;
      theta_valid_r <= 1'b0;
    end else begin
      step_valid_r  <= i_valid;
      theta_valid_r <= step_valid_r;
    end
  end

  // scale the slope by the tone
  always_ff @(posedge i_clk) begin
    step_r <= i_slope * i_tone;
  end

  // add the phase modulo one turn
  always_ff @(posedge i_clk) begin
    theta_r <= ANGLE_W'(i_phase) + ANGLE_W'(step_r);
  end

  // the step wraps modulo one turn
  logic unused_step;
  assign unused_step = ^step_r[SLOPE_PROD_W-1:ANGLE_W];

  oui_sincos #(
      .PHASE_W(ANGLE_W),
      .OUT_W  (SC_W)
  ) u_sincos (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(theta_valid_r),
      .i_phase(theta_r),
      .o_valid(o_valid),
      .o_cos  (o_cos),
      .o_sin  (o_sin)
  );

endmodule
