// Rotation factor from the fine-CFO angle

module oui_chest_cordic
  import oui_pkg::*;
  import oui_chest_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic signed [ANGLE_W-1:0] i_angle,
    output logic                      o_done,
    output logic signed [   CS_W-1:0] o_cos,
    output logic signed [   CS_W-1:0] o_sin
);

  localparam int STEPS = 14;
  localparam int STEP_W = 4;
  localparam int XY_W = 19;
  localparam int Z_W = ANGLE_W + 1;
  localparam logic signed [XY_W-1:0] X_START = 19'sd39797;

  // atan(2^-i) in units of 2 pi / 2^16
  localparam logic [STEPS-1:0][ANGLE_W-1:0] ATAN = {
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  logic                     busy_r;
  logic        [STEP_W-1:0] step_r;
  logic                     negate_r;
  logic signed [  XY_W-1:0] x_r;
  logic signed [  XY_W-1:0] y_r;
  logic signed [   Z_W-1:0] z_r;
  logic                     finish_r;
  logic                     done_r;
  logic signed [  CS_W-1:0] cos_r;
  logic signed [  CS_W-1:0] sin_r;
  logic signed [  XY_W-1:0] x_shift;
  logic signed [  XY_W-1:0] y_shift;
  logic signed [   Z_W-1:0] z_step;
  logic                     fold;
  logic signed [    XY_W:0] x_rounded;
  logic signed [    XY_W:0] y_rounded;

  // fold the angle into the right half plane
  assign fold = i_angle[ANGLE_W-1] ^ i_angle[ANGLE_W-2];

  // rotate once per cycle
  assign x_shift = x_r >>> step_r;
  assign y_shift = y_r >>> step_r;
  assign z_step = Z_W'(ATAN[step_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
      negate_r  <= 1'b0;
      x_r    <= '0;
      y_r    <= '0;
      z_r    <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      step_r <= '0;
      negate_r  <= fold;
      x_r    <= X_START;
      y_r    <= '0;
      z_r    <= fold ? Z_W'($signed(i_angle ^ {1'b1, {(ANGLE_W - 1) {1'b0}}}))
                     : Z_W'(i_angle);
    end else if (busy_r) begin
      if (z_r >= 0) begin
        x_r <= x_r - y_shift;
        y_r <= y_r + x_shift;
        z_r <= z_r - z_step;
      end else begin
        x_r <= x_r + y_shift;
        y_r <= y_r - x_shift;
        z_r <= z_r + z_step;
      end
      step_r <= step_r + 1'b1;
      if (step_r == STEP_W'(STEPS - 1)) busy_r <= 1'b0;
    end
  end

  // round to Q1.14 and undo the fold
  assign x_rounded = ((XY_W + 1)'(x_r) + (XY_W + 1)'(2)) >>> 2;
  assign y_rounded = ((XY_W + 1)'(y_r) + (XY_W + 1)'(2)) >>> 2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      finish_r <= 1'b0;
      done_r   <= 1'b0;
      cos_r    <= '0;
      sin_r    <= '0;
    end else begin
      finish_r <= busy_r && (step_r == STEP_W'(STEPS - 1));
      done_r   <= finish_r;
      if (finish_r) begin
        cos_r <= negate_r ? CS_W'(-x_rounded) : CS_W'(x_rounded);
        sin_r <= negate_r ? CS_W'(-y_rounded) : CS_W'(y_rounded);
      end
    end
  end

  assign o_done = done_r;
  assign o_cos  = cos_r;
  assign o_sin  = sin_r;

`ifndef SYNTHESIS
  // a new angle only once the last one is done
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
`endif

endmodule
