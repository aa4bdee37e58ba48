// Constellation levels of a row

module oui_det_levels
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                  i_clk,
    input  logic        [D_W-1:0] i_d,
    output det_levels_t           o_levels,
    output det_levels_t           o_levels_late
);

  typedef logic [LEVEL_W-1:0] level_t;

  level_t      d1;
  level_t      d2;
  level_t      d4;
  level_t      d8;
  det_levels_t levels_r;
  det_levels_t levels_late_r;

  // form the multiples by shifts and one addition each
  assign d1 = level_t'(i_d);
  assign d2 = level_t'(i_d) << 1;
  assign d4 = level_t'(i_d) << 2;
  assign d8 = level_t'(i_d) << 3;

  always_ff @(posedge i_clk) begin
    levels_r.d1  <= d1;
    levels_r.d2  <= d2;
    levels_r.d3  <= d2 + d1;
    levels_r.d4  <= d4;
    levels_r.d5  <= d4 + d1;
    levels_r.d6  <= d4 + d2;
    levels_r.d7  <= d8 - d1;
    levels_r.d10 <= d8 + d2;
    levels_r.d12 <= d8 + d4;
  end

  // hold a copy for the segment stage of the axes
  always_ff @(posedge i_clk) begin
    levels_late_r <= levels_r;
  end

  assign o_levels      = levels_r;
  assign o_levels_late = levels_late_r;

endmodule
