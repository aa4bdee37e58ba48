// FFT block exponent

module oui_fft_expo
  import oui_pkg::*;
  import oui_fft_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    // window values
    input  logic             i_push_valid,
    input  logic             i_push_real,
    input  logic             i_push_last,
    input  smp_t             i_push_data,
    // exponent of the finished window
    output logic             o_expo_valid,
    output logic [EXP_W-1:0] o_expo
);

  localparam int SQUARE_W = 2 * SMP_W;
  localparam int POWER_W = SQUARE_W + 1;

  logic                       square_valid_r;
  logic                       square_last_r;
  logic        [SQUARE_W-1:0] square_re_r;
  logic        [SQUARE_W-1:0] square_im_r;
  logic                       power_valid_r;
  logic                       power_last_r;
  logic        [ POWER_W-1:0] power_r;
  logic                       acc_done_r;
  logic        [ENERGY_W-1:0] acc_r;
  logic                       expo_valid_r;
  logic        [   EXP_W-1:0] expo_r;
  logic        [   EXP_W-1:0] expo_nxt;
  logic signed [SQUARE_W-1:0] prod_re;
  logic signed [SQUARE_W-1:0] prod_im;

  // square I and Q
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      square_valid_r <= 1'b0;
      square_last_r  <= 1'b0;
    end else begin
      square_valid_r <= i_push_valid && i_push_real;
      square_last_r  <= i_push_valid && i_push_real && i_push_last;
    end
  end

  assign prod_re = i_push_data.re * i_push_data.re;
  assign prod_im = i_push_data.im * i_push_data.im;

  always_ff @(posedge i_clk) begin
    square_re_r <= prod_re;
    square_im_r <= prod_im;
  end

  // add the two squares
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_valid_r <= 1'b0;
      power_last_r  <= 1'b0;
    end else begin
      power_valid_r <= square_valid_r;
      power_last_r  <= square_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    power_r <= POWER_W'(square_re_r) + POWER_W'(square_im_r);
  end

  // accumulate the window energy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r      <= '0;
      acc_done_r <= 1'b0;
    end else begin
      if (acc_done_r) acc_r <= '0;
      else if (power_valid_r) acc_r <= acc_r + ENERGY_W'(power_r);
      acc_done_r <= power_valid_r && power_last_r;
    end
  end

  // count the thresholds the energy reaches
  always_comb begin
    expo_nxt = '0;
    for (int i = 0; i < EXPO_MAX; i++) begin
      if ((acc_r >> (EXPO_THR0 + EXPO_STEP * i)) != '0) expo_nxt = expo_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expo_valid_r <= 1'b0;
      expo_r       <= '0;
    end else begin
      expo_valid_r <= acc_done_r;
      if (acc_done_r) expo_r <= expo_nxt;
    end
  end

  assign o_expo_valid = expo_valid_r;
  assign o_expo       = expo_r;

`ifndef SYNTHESIS
  // windows are separated by a flush
  a_acc_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_done_r |-> !power_valid_r);
`endif

endmodule
