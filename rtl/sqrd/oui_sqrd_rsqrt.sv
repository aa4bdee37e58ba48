// Pipelined reciprocal square root

module oui_sqrd_rsqrt
  import oui_sqrd_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [ TAG_W-1:0] i_tag,
    input  logic [RS_X_W-1:0] i_x,
    output logic              o_valid,
    output logic [ TAG_W-1:0] o_tag,
    output logic [RS_M_W-1:0] o_m,
    output logic [RS_J_W-1:0] o_j,
    output logic [RS_Y_W-1:0] o_y
);

  localparam int POSITION_W = $clog2(RS_X_W);

  logic                  valid1;
  logic [     TAG_W-1:0] tag1;
  logic [    RS_X_W-1:0] x1;
  logic [    RS_J_W-1:0] j1;
  logic                  valid3;
  logic [     TAG_W-1:0] tag3;
  logic [    RS_J_W-1:0] j3;
  logic [    RS_M_W-1:0] m2_r;
  logic [    RS_M_W-1:0] m3_r;
  logic [    RS_Y_W-1:0] y3_r;
  logic [POSITION_W-1:0] lead;
  logic [    RS_M_W-1:0] m_normalized;
  logic                  mid_valid;
  logic [     TAG_W-1:0] mid_tag;
  logic [    RS_M_W-1:0] mid_m;
  logic [    RS_J_W-1:0] mid_j;
  logic [    RS_Y_W-1:0] mid_y;

  // find the leading one
  always_comb begin
    lead = '0;
    for (int i = 0; i < RS_X_W; i++) begin
      if (i_x[i]) lead = POSITION_W'(i);
    end
  end

  // take x and its exponent in stage 1 and carry the tag and exponent on to stage 3
  oui_delay #(
      .WIDTH(TAG_W + RS_X_W + RS_J_W),
      .DEPTH(1)
  ) u_stage1_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data ({i_tag, i_x, RS_J_W'(lead >> 1)}),
      .o_valid(valid1),
      .o_data ({tag1, x1, j1})
  );

  oui_delay #(
      .WIDTH(TAG_W + RS_J_W),
      .DEPTH(2)
  ) u_stage3_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid1),
      .i_data ({tag1, j1}),
      .o_valid(valid3),
      .o_data ({tag3, j3})
  );

  // normalize to [1, 4) in UQ2.14, truncating
  assign m_normalized = RS_M_W'({x1, {RS_M_W{1'b0}}} >> (2 * int'(j1) + RS_M_W - 14));

  always_ff @(posedge i_clk) m2_r <= m_normalized;

  // look the seed up in the table
  always_ff @(posedge i_clk) begin
    m3_r <= m2_r;
    y3_r <= SEED[m2_r[RS_M_W-1-:SEED_IDX_W]];
  end

  // refine the seed by two Newton steps
  oui_sqrd_newton #(
      .TAG_W(TAG_W)
  ) u_step1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid3),
      .i_tag  (tag3),
      .i_m    (m3_r),
      .i_j    (j3),
      .i_y    (y3_r),
      .o_valid(mid_valid),
      .o_tag  (mid_tag),
      .o_m    (mid_m),
      .o_j    (mid_j),
      .o_y    (mid_y)
  );

  oui_sqrd_newton #(
      .TAG_W(TAG_W)
  ) u_step2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mid_valid),
      .i_tag  (mid_tag),
      .i_m    (mid_m),
      .i_j    (mid_j),
      .i_y    (mid_y),
      .o_valid(o_valid),
      .o_tag  (o_tag),
      .o_m    (o_m),
      .o_j    (o_j),
      .o_y    (o_y)
  );

`ifndef SYNTHESIS
  // zero has no reciprocal square root
  a_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_x != '0));

  // the normalized input lies in [1, 4)
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid1 |=> m2_r[RS_M_W-1-:2] != 2'b00);
`endif

endmodule
