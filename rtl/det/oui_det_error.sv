// Decision error energy

module oui_det_error
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                       i_clk,
    input  logic signed [     E_W-1:0] i_error_re,
    input  logic signed [     E_W-1:0] i_error_im,
    output logic        [ERR_SQ_W-1:0] o_energy
);

  localparam logic signed [E_W-1:0] ERROR_MAX = E_W'((1 << (ERR_W - 1)) - 1);
  localparam logic signed [E_W-1:0] ERROR_MIN = -E_W'(1 << (ERR_W - 1));

  logic signed [     E_W-1:0] rounded_re;
  logic signed [     E_W-1:0] rounded_im;
  logic signed [   ERR_W-1:0] short_re_r;
  logic signed [   ERR_W-1:0] short_im_r;
  logic        [ERR_SQ_W-2:0] square_re_r;
  logic        [ERR_SQ_W-2:0] square_im_r;
  logic        [ERR_SQ_W-1:0] energy_r;

  // drop four bits and saturate
  assign rounded_re = (i_error_re + E_W'(1 << (ERR_SHIFT - 1))) >>> ERR_SHIFT;
  assign rounded_im = (i_error_im + E_W'(1 << (ERR_SHIFT - 1))) >>> ERR_SHIFT;

  always_ff @(posedge i_clk) begin
    if (rounded_re > ERROR_MAX) short_re_r <= ERR_W'(ERROR_MAX);
    else if (rounded_re < ERROR_MIN) short_re_r <= ERR_W'(ERROR_MIN);
    else short_re_r <= ERR_W'(rounded_re);
    if (rounded_im > ERROR_MAX) short_im_r <= ERR_W'(ERROR_MAX);
    else if (rounded_im < ERROR_MIN) short_im_r <= ERR_W'(ERROR_MIN);
    else short_im_r <= ERR_W'(rounded_im);
  end

  // square and add
  always_ff @(posedge i_clk) begin
    square_re_r <= (ERR_SQ_W - 1)'(short_re_r * short_re_r);
    square_im_r <= (ERR_SQ_W - 1)'(short_im_r * short_im_r);
  end

  always_ff @(posedge i_clk) begin
    energy_r <= ERR_SQ_W'(square_re_r) + ERR_SQ_W'(square_im_r);
  end

  assign o_energy = energy_r;

endmodule
