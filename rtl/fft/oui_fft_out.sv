// FFT output scaling and tone beats

module oui_fft_out
  import oui_pkg::*;
  import oui_fft_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // last butterfly
    input  logic                      i_valid,
    input  logic signed [FINAL_W-1:0] i_re,
    input  logic signed [FINAL_W-1:0] i_im,
    // symbol exponent and descriptor
    input  logic                      i_exponent_valid,
    input  logic        [  EXP_W-1:0] i_exponent,
    input  logic                      i_flush_valid,
    input  sym_desc_t                 i_flush_desc,
    // tone beats
    output logic                      o_tone_valid,
    output tone_beat_t                o_tone
);

  localparam int ROUND_W = FINAL_W + 1;
  localparam int COUNT_W = FRAME_W + 1;
  localparam logic signed [ROUND_W-1:0] TONE_HIGH = ROUND_W'(TONE_MAX);
  localparam logic signed [ROUND_W-1:0] TONE_LOW = -ROUND_W'(TONE_MAX);

  // output frame count, odd frames are flush frames
  logic        [COUNT_W-1:0] count_r;
  logic                      real_frame;
  logic        [  ANT_W-1:0] antenna;
  logic        [  BIN_W-1:0] q;

  // symbol state
  logic        [  EXP_W-1:0] exponent_r;
  logic                      exponent_fresh_r;
  sym_desc_t                 desc_r;
  logic                      desc_fresh_r;

  // rounding stage
  logic                      rounded_valid_r;
  logic        [  ANT_W-1:0] rounded_antenna_r;
  logic        [  BIN_W-1:0] rounded_q_r;
  logic signed [ROUND_W-1:0] rounded_re_r;
  logic signed [ROUND_W-1:0] rounded_im_r;
  logic signed [ROUND_W-1:0] half;

  // shift and clamp stage
  logic                      clamped_valid_r;
  logic        [  ANT_W-1:0] clamped_antenna_r;
  logic        [  BIN_W-1:0] clamped_q_r;
  tone_t                     clamped_r;
  logic signed [ROUND_W-1:0] shifted_re;
  logic signed [ROUND_W-1:0] shifted_im;

  logic                      symbol_end;

  // beat
  logic                      tone_valid_r;
  tone_beat_t                tone_r;

  // clamp symmetrically to the tone range
  function automatic logic signed [TONE_W-1:0] clamp_tone(logic signed [ROUND_W-1:0] v);
    if (v > TONE_HIGH) return TONE_W'(TONE_HIGH);
    if (v < TONE_LOW) return TONE_W'(TONE_LOW);
    return TONE_W'(v);
  endfunction

  assign real_frame = !count_r[COUNT_W-1];
  assign antenna    = count_r[ANT_W-1:0];
  assign q          = count_r[FRAME_W-1:ANT_W];
  assign half       = (exponent_r == '0) ? '0 : ROUND_W'(1) <<< (exponent_r - 1'b1);

  // count outputs, starting inside the flush frame before the first window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= COUNT_W'(FRAME_LEN + stage_pos_init(STAGES + 1));
    end else if (i_valid) begin
      count_r <= count_r + 1'b1;
    end
  end

  // hold the exponent and descriptor of the symbol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exponent_r       <= '0;
      exponent_fresh_r <= 1'b0;
    end else begin
      if (i_exponent_valid) begin
        exponent_r       <= i_exponent;
        exponent_fresh_r <= 1'b1;
      end else if (symbol_end) begin
        exponent_fresh_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) desc_r <= '0;
    else if (i_flush_valid) desc_r <= i_flush_desc;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_fresh_r <= 1'b0;
    end else begin
      if (i_flush_valid) desc_fresh_r <= 1'b1;
      else if (tone_valid_r && tone_r.last) desc_fresh_r <= 1'b0;
    end
  end

  // add the rounding half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rounded_valid_r <= 1'b0;
    end else begin
      rounded_valid_r <= i_valid && real_frame;
    end
  end

  always_ff @(posedge i_clk) begin
    rounded_antenna_r <= antenna;
    rounded_q_r <= q;
    rounded_re_r <= ROUND_W'(i_re) + half;
    rounded_im_r <= ROUND_W'(i_im) + half;
  end

  // shift by the exponent and clamp
  assign shifted_re = rounded_re_r >>> exponent_r;
  assign shifted_im = rounded_im_r >>> exponent_r;
  assign symbol_end  = clamped_valid_r && (clamped_q_r == BIN_W'(FFT_N - 1))
      && (clamped_antenna_r == ANT_W'(NUM_ANT - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clamped_valid_r <= 1'b0;
    end else begin
      clamped_valid_r <= rounded_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    clamped_antenna_r <= rounded_antenna_r;
    clamped_q_r <= rounded_q_r;
    clamped_r.re <= clamp_tone(shifted_re);
    clamped_r.im <= clamp_tone(shifted_im);
  end

  // gather four antennas into one beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tone_valid_r <= 1'b0;
    end else begin
      tone_valid_r <= clamped_valid_r && (clamped_antenna_r == ANT_W'(NUM_ANT - 1));
    end
  end

  // Reset every field of the beat but the tones, because the receiving units decode them in
  // every cycle and mask them only with the valid bit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tone_r.desc  <= '0;
      tone_r.expo  <= '0;
      tone_r.bin   <= '0;
      tone_r.first <= 1'b0;
      tone_r.last  <= 1'b0;
    end else if (clamped_valid_r) begin
      tone_r.data[clamped_antenna_r] <= clamped_r;
      tone_r.desc                    <= desc_r;
      tone_r.expo                    <= exponent_r;
      tone_r.bin                     <= bitrev(clamped_q_r);
      tone_r.first                   <= (clamped_q_r == '0);
      tone_r.last                    <= (clamped_q_r == BIN_W'(FFT_N - 1));
    end
  end

  assign o_tone_valid = tone_valid_r;
  assign o_tone       = tone_r;

`ifndef SYNTHESIS
  // the exponent is in place before the first tone is scaled
  a_exponent_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && real_frame && (q == '0) && (antenna == '0)) |-> exponent_fresh_r);

  // the descriptor is in place before the first beat
  a_desc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (clamped_valid_r && (clamped_q_r == '0) && (clamped_antenna_r == '0)) |-> desc_fresh_r);

  // the exponent holds while a symbol is scaled
  a_exponent_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rounded_valid_r || clamped_valid_r) |-> !i_exponent_valid);
`endif

endmodule
