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
    output logic                  o_neg,
    output logic signed [E_W-1:0] o_err
);

  typedef logic [LEVEL_W-1:0] level_t;

  // magnitude
  logic        [MAG_W-1:0] mag_r;
  logic                    neg_r;
  logic                    no_level_r;

  // region tests and multiples of the magnitude
  logic                    above2_r;
  logic                    above4_r;
  logic                    above6_r;
  logic                    no_level_rr;
  logic                    neg_rr;
  level_t                  a1_r;
  level_t                  a2_r;
  level_t                  a3_r;
  level_t                  a4_r;

  // operands of each output
  level_t                  plus        [BITS_PER_AXIS];
  level_t                  minus       [BITS_PER_AXIS];
  level_t                  point;
  logic signed [  G_W-1:0] g_r         [BITS_PER_AXIS];
  logic                    neg_rrr;
  logic signed [  E_W-1:0] err_r;

  // take the magnitude
  always_ff @(posedge i_clk) begin
    neg_r      <= (i_x < 0);
    mag_r      <= (i_x < 0) ? MAG_W'(-i_x) : MAG_W'(i_x);
    no_level_r <= i_no_level;
  end

  // compare against the breakpoints
  always_ff @(posedge i_clk) begin
    above2_r    <= level_t'(mag_r) > i_levels.d2;
    above4_r    <= level_t'(mag_r) > i_levels.d4;
    above6_r    <= level_t'(mag_r) > i_levels.d6;
    neg_rr      <= neg_r;
    no_level_rr <= no_level_r;
    a1_r        <= level_t'(mag_r);
    a2_r        <= level_t'(mag_r) << 1;
    a3_r        <= (level_t'(mag_r) << 1) + level_t'(mag_r);
    a4_r        <= level_t'(mag_r) << 2;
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
        plus[0]  = above2_r ? a2_r : a1_r;
        minus[0] = above2_r ? i_levels_late.d2 : '0;
        plus[1]  = i_levels_late.d2;
        minus[1] = a1_r;
        point    = above2_r ? i_levels_late.d3 : i_levels_late.d1;
      end
      MOD_QAM64: begin
        if (!above2_r) begin
          plus[0]  = a1_r;
          plus[1]  = i_levels_late.d6;
          minus[1] = a2_r;
          point    = i_levels_late.d1;
        end else if (!above4_r) begin
          plus[0]  = a2_r;
          minus[0] = i_levels_late.d2;
          plus[1]  = i_levels_late.d4;
          minus[1] = a1_r;
          point    = i_levels_late.d3;
        end else if (!above6_r) begin
          plus[0]  = a3_r;
          minus[0] = i_levels_late.d6;
          plus[1]  = i_levels_late.d4;
          minus[1] = a1_r;
          point    = i_levels_late.d5;
        end else begin
          plus[0]  = a4_r;
          minus[0] = i_levels_late.d12;
          plus[1]  = i_levels_late.d10;
          minus[1] = a2_r;
          point    = i_levels_late.d7;
        end
        if (!above4_r) begin
          plus[2]  = a1_r;
          minus[2] = i_levels_late.d2;
        end else begin
          plus[2]  = i_levels_late.d6;
          minus[2] = a1_r;
        end
      end
      default: begin
        plus[0] = a1_r;
      end
    endcase
    if (no_level_rr) point = '0;
  end

  // form each output
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BITS_PER_AXIS; b++) g_r[b] <= G_W'(plus[b]) - G_W'(minus[b]);
    neg_rrr <= neg_rr;
    err_r   <= E_W'(a1_r) - E_W'(point);
  end

  // the breakpoints need only the even multiples
  logic unused_levels;
  assign unused_levels = ^{i_levels.d1, i_levels.d3, i_levels.d5, i_levels.d7, i_levels.d10,
                           i_levels.d12};

  assign o_g = g_r;
  assign o_neg = neg_rrr;
  assign o_err = err_r;

endmodule
