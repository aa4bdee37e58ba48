// FFT butterfly with flop delay line

module oui_fft_bf
  import oui_pkg::*;
  import oui_fft_pkg::*;
#(
    parameter  int STAGE = 2,
    localparam int IN_W  = level_w(STAGE - 1),
    localparam int OUT_W = level_w(STAGE)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic signed [ IN_W-1:0] i_re,
    input  logic signed [ IN_W-1:0] i_im,
    output logic                    o_valid,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  localparam int DELAY = stage_delay(STAGE);
  localparam int HALF_BIT = FRAME_W + 1 - STAGE;
  localparam bit ROTATE = (STAGE % 2) == 0;

  typedef struct packed {
    logic signed [OUT_W-1:0] re;
    logic signed [OUT_W-1:0] im;
  } level_t;

  logic   [FRAME_W-1:0] position_r;
  logic                 second;
  logic                 minus_j;
  level_t               delay_r    [DELAY];
  level_t               delayed;
  level_t               raw;
  level_t               lower;
  level_t               sum;
  level_t               difference;
  logic                 valid_r;
  level_t               out_r;

  // decode the frame position
  assign second = position_r[HALF_BIT-1];
  assign minus_j = ROTATE && position_r[HALF_BIT];

  // rotate the lower input by -j on the odd half of a radix-2^2 pair
  assign raw.re = OUT_W'(i_re);
  assign raw.im = OUT_W'(i_im);
  assign lower.re = minus_j ? raw.im : raw.re;
  assign lower.im = minus_j ? -raw.re : raw.im;

  // add and subtract against the oldest delay entry
  assign delayed = delay_r[DELAY-1];
  assign sum.re = delayed.re + lower.re;
  assign sum.im = delayed.im + lower.im;
  assign difference.re = delayed.re - lower.re;
  assign difference.im = delayed.im - lower.im;

  // count the frame position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= FRAME_W'(stage_pos_init(STAGE));
      valid_r    <= 1'b0;
    end else begin
      if (i_valid) position_r <= position_r + 1'b1;
      valid_r <= i_valid;
    end
  end

  // Shift the delay line on every value. It has no reset, because its power-up words reach only
  // the flush frame, and the unknown first window of a netlist simulated from X is pessimism of
  // the cell models.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      delay_r[0] <= second ? difference : raw;
      for (int i = 1; i < DELAY; i++) delay_r[i] <= delay_r[i-1];
      out_r <= second ? sum : delayed;
    end
  end

  assign o_valid = valid_r;
  assign o_re    = out_r.re;
  assign o_im    = out_r.im;

endmodule
