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
  localparam int YY_W = 2 * RS_Y_W;
  localparam int T_W = RS_Y_W + 1;
  localparam int MT_W = RS_M_W + T_W;
  localparam int U_W = MT_W - 15;
  localparam int VN_W = RS_Y_W + 1;
  localparam int YV_W = RS_Y_W + VN_W;
  localparam logic [U_W:0] THREE = (U_W + 1)'(3 << 14);

  logic              valid_r [1:STAGES];
  logic [ TAG_W-1:0] tag_r   [1:STAGES];
  logic [RS_M_W-1:0] m_r     [1:STAGES];
  logic [RS_J_W-1:0] j_r     [1:STAGES];
  logic [RS_Y_W-1:0] y_r     [1:STAGES];
  logic [  YY_W-1:0] yy_r;
  logic [   T_W-1:0] t_r;
  logic [  MT_W-1:0] mt_r;
  logic [   U_W-1:0] u_r;
  logic [  VN_W-1:0] v_r;
  logic [  YV_W-1:0] yv_r;
  logic [RS_Y_W-1:0] y_out_r;
  logic [     U_W:0] diff;
  logic [ YV_W-15:0] y_next;

  // carry the operands along
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 1; i <= STAGES; i++) valid_r[i] <= 1'b0;
    end else begin
      valid_r[1] <= i_valid;
      for (int i = 2; i <= STAGES; i++) valid_r[i] <= valid_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[1] <= i_tag;
    m_r[1]   <= i_m;
    j_r[1]   <= i_j;
    y_r[1]   <= i_y;
    for (int i = 2; i <= STAGES; i++) begin
      tag_r[i] <= tag_r[i-1];
      m_r[i]   <= m_r[i-1];
      j_r[i]   <= j_r[i-1];
      y_r[i]   <= y_r[i-1];
    end
  end

  // square the estimate
  always_ff @(posedge i_clk) yy_r <= YY_W'(i_y) * YY_W'(i_y);

  always_ff @(posedge i_clk) t_r <= T_W'((yy_r + YY_W'(1 << 14)) >> 15);

  // times the input
  always_ff @(posedge i_clk) mt_r <= MT_W'(m_r[2]) * MT_W'(t_r);

  always_ff @(posedge i_clk) u_r <= U_W'((mt_r + MT_W'(1 << 14)) >> 15);

  // three minus the product, never below zero
  assign diff = THREE - (U_W + 1)'(u_r);

  always_ff @(posedge i_clk) v_r <= diff[U_W] ? '0 : VN_W'(diff);

  // times the estimate, halved
  always_ff @(posedge i_clk) yv_r <= YV_W'(y_r[5]) * YV_W'(v_r);

  assign y_next = (YV_W - 14)'((yv_r + YV_W'(1 << 14)) >> 15);

  always_ff @(posedge i_clk) begin
    y_out_r <= (y_next > (YV_W - 14)'({RS_Y_W{1'b1}})) ? {RS_Y_W{1'b1}} : RS_Y_W'(y_next);
  end

  assign o_valid = valid_r[STAGES];
  assign o_tag   = tag_r[STAGES];
  assign o_m     = m_r[STAGES];
  assign o_j     = j_r[STAGES];
  assign o_y     = y_out_r;

`ifndef SYNTHESIS
  // the correction term stays positive for any seed of the table
  a_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[5] |-> !diff[U_W]);
`endif

endmodule
