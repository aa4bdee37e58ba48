// Newton step of the reciprocal square root

module oui_sqrd_newton
  import oui_sqrd_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [ TAG_W-1:0] i_tag,
    input  logic [RS_M_W-1:0] i_m,
    input  logic [RS_J_W-1:0] i_j,
    input  logic [RS_Y_W-1:0] i_y,
    output logic              o_valid,
    output logic [ TAG_W-1:0] o_tag,
    output logic [RS_M_W-1:0] o_m,
    output logic [RS_J_W-1:0] o_j,
    output logic [RS_Y_W-1:0] o_y
);

  localparam int STAGES = 7;
  localparam int Y_SQUARE_W = 2 * RS_Y_W;
  localparam int T_W = RS_Y_W + 1;
  localparam int M_T_W = RS_M_W + T_W;
  localparam int U_W = M_T_W - 15;
  localparam int CORRECTION_W = RS_Y_W + 1;
  localparam int Y_V_W = RS_Y_W + CORRECTION_W;
  localparam logic [U_W:0] THREE = (U_W + 1)'(3 << 14);

  localparam int CARRY_W = TAG_W + RS_M_W + RS_J_W;

  logic                    valid2;
  logic [       TAG_W-1:0] tag2;
  logic [      RS_M_W-1:0] m2;
  logic [      RS_J_W-1:0] j2;
  logic [      RS_Y_W-1:0] y2;
  logic                    valid5;
  logic [       TAG_W-1:0] tag5;
  logic [      RS_M_W-1:0] m5;
  logic [      RS_J_W-1:0] j5;
  logic [      RS_Y_W-1:0] y5;
  logic [  Y_SQUARE_W-1:0] y_square_r;
  logic [         T_W-1:0] t_r;
  logic [       M_T_W-1:0] m_t_r;
  logic [         U_W-1:0] m_t_rounded_r;
  logic [CORRECTION_W-1:0] v_r;
  logic [       Y_V_W-1:0] y_v_r;
  logic [      RS_Y_W-1:0] y_out_r;
  logic [           U_W:0] difference;
  logic [      Y_V_W-15:0] y_next;

  // carry the operands along, m taken in stage 2 and y in stage 5
  oui_delay #(
      .WIDTH(CARRY_W + RS_Y_W),
      .DEPTH(2)
  ) u_stage2_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data ({i_tag, i_m, i_j, i_y}),
      .o_valid(valid2),
      .o_data ({tag2, m2, j2, y2})
  );

  oui_delay #(
      .WIDTH(CARRY_W + RS_Y_W),
      .DEPTH(3)
  ) u_stage5_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid2),
      .i_data ({tag2, m2, j2, y2}),
      .o_valid(valid5),
      .o_data ({tag5, m5, j5, y5})
  );

  oui_delay #(
      .WIDTH(CARRY_W),
      .DEPTH(STAGES - 5)
  ) u_stage7_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid5),
      .i_data ({tag5, m5, j5}),
      .o_valid(o_valid),
      .o_data ({o_tag, o_m, o_j})
  );

  // square the estimate
  always_ff @(posedge i_clk) y_square_r <= Y_SQUARE_W'(i_y) * Y_SQUARE_W'(i_y);

  always_ff @(posedge i_clk) t_r <= T_W'((y_square_r + Y_SQUARE_W'(1 << 14)) >> 15);

  // multiply by the input
  always_ff @(posedge i_clk) m_t_r <= M_T_W'(m2) * M_T_W'(t_r);

  always_ff @(posedge i_clk) m_t_rounded_r <= U_W'((m_t_r + M_T_W'(1 << 14)) >> 15);

  // subtract the product from three, clamped at zero
  assign difference = THREE - (U_W + 1)'(m_t_rounded_r);

  always_ff @(posedge i_clk) v_r <= difference[U_W] ? '0 : CORRECTION_W'(difference);

  // multiply by the estimate and halve
  always_ff @(posedge i_clk) y_v_r <= Y_V_W'(y5) * Y_V_W'(v_r);

  assign y_next = (Y_V_W - 14)'((y_v_r + Y_V_W'(1 << 14)) >> 15);

  always_ff @(posedge i_clk) begin
    y_out_r <= (y_next > (Y_V_W - 14)'({RS_Y_W{1'b1}})) ? {RS_Y_W{1'b1}} : RS_Y_W'(y_next);
  end

  assign o_y = y_out_r;

`ifndef SYNTHESIS
  // the correction term stays positive for any seed of the table
  a_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid5 |-> !difference[U_W]);
`endif

endmodule
