// CORDIC and sine table test harness

module tb_lib_top (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic signed [23:0] i_re,
    input  logic signed [23:0] i_im,
    input  logic        [15:0] i_phase,
    output logic               o_angle_valid,
    output logic signed [15:0] o_angle,
    output logic        [24:0] o_mag,
    output logic               o_trig_valid,
    output logic signed [15:0] o_cos,
    output logic signed [15:0] o_sin
);

  oui_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_re   (i_re),
      .i_im   (i_im),
      .o_valid(o_angle_valid),
      .o_angle(o_angle),
      .o_mag  (o_mag)
  );

  oui_sincos u_sincos (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_phase(i_phase),
      .o_valid(o_trig_valid),
      .o_cos  (o_cos),
      .o_sin  (o_sin)
  );

endmodule
