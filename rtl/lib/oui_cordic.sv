// Vectoring CORDIC

module oui_cordic #(
    parameter int IN_W    = 24,
    parameter int ANGLE_W = 16,
    parameter int ITER    = 14
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_re,
    input  logic signed [   IN_W-1:0] i_im,
    output logic                      o_valid,
    output logic signed [ANGLE_W-1:0] o_angle,
    output logic        [     IN_W:0] o_mag
);

  localparam int GUARD = 2;
  localparam int XY_W = IN_W + 2 + GUARD;
  localparam int Z_GUARD = 2;
  localparam int Z_W = ANGLE_W + Z_GUARD;
  localparam real PI = 3.14159265358979323846;

  typedef logic signed [Z_W-1:0] angle_table_t[ITER];

  // atan(2^-i) in units of 2^-Z_W turns, rounded to nearest
  function automatic angle_table_t make_angles();
    angle_table_t angles;
    for (int i = 0; i < ITER; i++) begin
      angles[i] = Z_W'($rtoi($atan(2.0 ** (-i)) / (2.0 * PI) * (2.0 ** Z_W) + 0.5));
    end
    return angles;
  endfunction

  localparam angle_table_t ANGLES = make_angles();

  logic                      valid_r [ITER+2];
  logic signed [   XY_W-1:0] x_r     [ITER+1];
  logic signed [   XY_W-1:0] y_r     [ITER+1];
  logic signed [    Z_W-1:0] z_r     [ITER+1];
  logic signed [ANGLE_W-1:0] angle_r;
  logic        [     IN_W:0] mag_r;

  // valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < ITER + 2; s++) valid_r[s] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
      for (int s = 1; s < ITER + 2; s++) valid_r[s] <= valid_r[s-1];
    end
  end

  // fold the left half-plane onto the right by a half turn
  always_ff @(posedge i_clk) begin
    if (i_re < 0) begin
      x_r[0] <= -(XY_W'(i_re) <<< GUARD);
      y_r[0] <= -(XY_W'(i_im) <<< GUARD);
      z_r[0] <= {1'b1, {(Z_W - 1) {1'b0}}};
    end else begin
      x_r[0] <= XY_W'(i_re) <<< GUARD;
      y_r[0] <= XY_W'(i_im) <<< GUARD;
      z_r[0] <= '0;
    end
  end

  // rotate toward the real axis, one iteration per stage
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    always_ff @(posedge i_clk) begin
      if (!y_r[i][XY_W-1]) begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] + ANGLES[i];
      end else begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] - ANGLES[i];
      end
    end
  end

  // round the angle, drop the guard bits of the magnitude
  always_ff @(posedge i_clk) begin
    angle_r <= ANGLE_W'((z_r[ITER] + Z_W'(1 << (Z_GUARD - 1))) >>> Z_GUARD);
    mag_r   <= (IN_W + 1)'(x_r[ITER] >>> GUARD);
  end

  assign o_valid = valid_r[ITER+1];
  assign o_angle = angle_r;
  assign o_mag   = mag_r;

`ifndef SYNTHESIS
  // x never goes negative
  a_mag_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[ITER] |-> !x_r[ITER][XY_W-1]);
`endif

endmodule
