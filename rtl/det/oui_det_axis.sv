// Max-log axis functions

module oui_det_axis
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                  i_clk,
    input  logic signed [V_W-1:0] i_x,
    input  det_levels_t           i_levels,
    input  det_levels_t           i_levels_late,
    input  mod_e                  i_modu,
    input  logic                  i_no_level,
    output logic signed [G_W-1:0] o_g          [BITS_PER_AXIS],
    output logic                  o_negative,
    output logic signed [E_W-1:0] o_error
);

  typedef logic [LEVEL_W-1:0] level_t;

  // magnitude
  logic        [MAG_W-1:0] magnitude_r;
  logic                    negative_r;
  logic                    no_level_r;

  // region tests and multiples of the magnitude
  logic                    above2_r;
  logic                    above4_r;
  logic                    above6_r;
  logic                    no_level_rr;
  logic                    negative_rr;
  level_t                  magnitude1_r;
  level_t                  magnitude2_r;
  level_t                  magnitude3_r;
  level_t                  magnitude4_r;

  // operands of each output
  level_t                  plus         [BITS_PER_AXIS];
  level_t                  minus        [BITS_PER_AXIS];
  level_t                  point;
  logic signed [  G_W-1:0] g_r          [BITS_PER_AXIS];
  logic                    negative_rrr;
  logic signed [  E_W-1:0] error_r;

  // take the magnitude
  always_ff @(posedge i_clk) begin
    negative_r  <= (i_x < 0);
    magnitude_r <= (i_x < 0) ? MAG_W'(-i_x) : MAG_W'(i_x);
    no_level_r  <= i_no_level;
  end

  // compare against the breakpoints
  always_ff @(posedge i_clk) begin
    above2_r     <= level_t'(magnitude_r) > i_levels.d2;
    above4_r     <= level_t'(magnitude_r) > i_levels.d4;
    above6_r     <= level_t'(magnitude_r) > i_levels.d6;
    negative_rr  <= negative_r;
    no_level_rr  <= no_level_r;
    magnitude1_r <= level_t'(magnitude_r);
    magnitude2_r <= level_t'(magnitude_r) << 1;
    magnitude3_r <= (level_t'(magnitude_r) << 1) + level_t'(magnitude_r);
    magnitude4_r <= level_t'(magnitude_r) << 2;
  end

  // pick the segment of each bit
  always_comb begin
    for (int b = 0; b < BITS_PER_AXIS; b++) begin
      plus[b]  = '0;
      minus[b] = '0;
    end
    point = i_levels_late.d1;
    case (i_modu)
      MOD_QAM16: begin
        plus[0]  = above2_r ? magnitude2_r : magnitude1_r;
        minus[0] = above2_r ? i_levels_late.d2 : '0;
        plus[1]  = i_levels_late.d2;
        minus[1] = magnitude1_r;
        point    = above2_r ? i_levels_late.d3 : i_levels_late.d1;
      end
      MOD_QAM64: begin
        if (!above2_r) begin
          plus[0]  = magnitude1_r;
          plus[1]  = i_levels_late.d6;
          minus[1] = magnitude2_r;
          point    = i_levels_late.d1;
        end else if (!above4_r) begin
          plus[0]  = magnitude2_r;
          minus[0] = i_levels_late.d2;
          plus[1]  = i_levels_late.d4;
          minus[1] = magnitude1_r;
          point    = i_levels_late.d3;
        end else if (!above6_r) begin
          plus[0]  = magnitude3_r;
          minus[0] = i_levels_late.d6;
          plus[1]  = i_levels_late.d4;
          minus[1] = magnitude1_r;
          point    = i_levels_late.d5;
        end else begin
          plus[0]  = magnitude4_r;
          minus[0] = i_levels_late.d12;
          plus[1]  = i_levels_late.d10;
          minus[1] = magnitude2_r;
          point    = i_levels_late.d7;
        end
        if (!above4_r) begin
          plus[2]  = magnitude1_r;
          minus[2] = i_levels_late.d2;
        end else begin
          plus[2]  = i_levels_late.d6;
          minus[2] = magnitude1_r;
        end
      end
      default: begin
        plus[0] = magnitude1_r;
      end
    endcase
    if (no_level_rr) point = '0;
  end

  // form each output
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BITS_PER_AXIS; b++) g_r[b] <= G_W'(plus[b]) - G_W'(minus[b]);
    negative_rrr <= negative_rr;
    error_r <= E_W'(magnitude1_r) - E_W'(point);
  end

  // the breakpoints need only the even multiples
  logic unused_levels;
  assign unused_levels = ^{i_levels.d1, i_levels.d3, i_levels.d5, i_levels.d7, i_levels.d10,
                           i_levels.d12};

  assign o_g = g_r;
  assign o_negative = negative_rrr;
  assign o_error = error_r;

endmodule
