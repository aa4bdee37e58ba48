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
    output logic             o_exponent_valid,
    output logic [EXP_W-1:0] o_exponent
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
  logic                       energy_done_r;
  logic        [ENERGY_W-1:0] energy_r;
  logic                       exponent_valid_r;
  logic        [   EXP_W-1:0] exponent_r;
  logic        [   EXP_W-1:0] exponent_nxt;
  logic signed [SQUARE_W-1:0] product_re;
  logic signed [SQUARE_W-1:0] product_im;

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

  assign product_re = i_push_data.re * i_push_data.re;
  assign product_im = i_push_data.im * i_push_data.im;

  always_ff @(posedge i_clk) begin
    square_re_r <= product_re;
    square_im_r <= product_im;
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
      energy_r      <= '0;
      energy_done_r <= 1'b0;
    end else begin
      if (energy_done_r) energy_r <= '0;
      else if (power_valid_r) energy_r <= energy_r + ENERGY_W'(power_r);
      energy_done_r <= power_valid_r && power_last_r;
    end
  end

  // count the thresholds the energy reaches
  always_comb begin
    exponent_nxt = '0;
    for (int i = 0; i < EXPO_MAX; i++) begin
      if ((energy_r >> (EXPO_THR0 + EXPO_STEP * i)) != '0) exponent_nxt = exponent_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exponent_valid_r <= 1'b0;
      exponent_r       <= '0;
    end else begin
      exponent_valid_r <= energy_done_r;
      if (energy_done_r) exponent_r <= exponent_nxt;
    end
  end

  assign o_exponent_valid = exponent_valid_r;
  assign o_exponent       = exponent_r;

`ifndef SYNTHESIS
  // windows are separated by a flush
  a_energy_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) energy_done_r |-> !power_valid_r);
`endif

endmodule
