// Channel estimation types

package oui_chest_pkg;

  import oui_pkg::*;

  // widths
  localparam int ACC_W = 18;
  localparam int CS_W = 16;
  localparam int DIFF_W = ACC_W;
  localparam int NOISE_W = 46;
  localparam int SIGMA2_W = 32;
  localparam int SHIFT_W = EXP_W;
  localparam int POS_W = BIN_W;
  localparam int QUEUE_DEPTH = 128;
  localparam int QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);

  // read port latency seen by oui_sqrd
  localparam int H_RD_LAT = 8;

  // noise normalization, round(2^21 / used tones)
  localparam int NORM_W = 16;
  localparam logic [NORM_W-1:0] NORM_40 = 16'd18396;
  localparam logic [NORM_W-1:0] NORM_20 = 16'd37449;
  localparam int NORM_SHIFT = 20;

  // accumulator word kept in the H store
  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  typedef acc_t [H_COLS-1:0][NUM_ANT-1:0] acc_word_t;

  typedef struct packed {
    logic signed [DIFF_W-1:0] re;
    logic signed [DIFF_W-1:0] im;
  } diff_t;

  typedef diff_t [NUM_ANT-1:0] diff_word_t;

  // training beat held in the queue
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic                  bw40;
    logic                  smooth;
    logic [FLOOR_W-1:0]    sigma2_floor;
    logic                  qr_bank;
    logic                  mtf;
    logic [1:0]            idx;
    logic                  first;
    logic                  last;
    logic [EXP_W-1:0]      expo;
    logic [BIN_W-1:0]      bin;
    logic [USED_IDX_W-1:0] tone;
  } beat_info_t;

  typedef struct packed {
    beat_info_t info;
    tone_word_t data;
  } beat_t;

  // kind of an H store read
  typedef enum logic [1:0] {
    ROLE_CENTER = 2'd0,
    ROLE_LEFT   = 2'd1,
    ROLE_RIGHT  = 2'd2,
    ROLE_PILOT  = 2'd3
  } rd_role_e;

  // bit-reversed position of a bin in the FFT output
  function automatic logic [POS_W-1:0] bin_pos(logic [BIN_W-1:0] bin);
    logic [POS_W-1:0] pos;
    for (int i = 0; i < BIN_W; i++) pos[i] = bin[BIN_W-1-i];
    return pos;
  endfunction

  // used-tone index of a bin, with a valid flag in the top bit
  function automatic logic [USED_IDX_W:0] bin_to_used(logic bw40, logic [BIN_W-1:0] bin);
    logic signed [BIN_W:0] k;
    logic [BIN_W-1:0] mag;
    logic in_band;
    logic [USED_IDX_W-1:0] tone;
    k   = $signed({bin[BIN_W-1], bin});
    mag = k[BIN_W] ? BIN_W'(-k) : BIN_W'(k);
    if (bw40) begin
      in_band = (mag >= 7'd2) && (mag <= 7'd58);
      tone = k[BIN_W] ? USED_IDX_W'(k + 8'sd58) : USED_IDX_W'(k + 8'sd55);
    end else begin
      in_band = (mag >= 7'd1) && (mag <= 7'd28);
      tone = k[BIN_W] ? USED_IDX_W'(k + 8'sd28) : USED_IDX_W'(k + 8'sd27);
    end
    return {in_band, tone};
  endfunction

  // number of used tones
  function automatic logic [USED_IDX_W:0] used_count(logic bw40);
    return bw40 ? (USED_IDX_W + 1)'(USED_40) : (USED_IDX_W + 1)'(USED_20);
  endfunction

  // neighbours in the same half band
  function automatic logic has_left(logic bw40, logic [USED_IDX_W-1:0] tone);
    logic [USED_IDX_W-1:0] half;
    half = bw40 ? USED_IDX_W'(USED_40 / 2) : USED_IDX_W'(USED_20 / 2);
    return (tone != '0) && (tone != half);
  endfunction

  function automatic logic has_right(logic bw40, logic [USED_IDX_W-1:0] tone);
    logic [USED_IDX_W-1:0] half;
    logic [USED_IDX_W-1:0] top;
    half = bw40 ? USED_IDX_W'(USED_40 / 2) : USED_IDX_W'(USED_20 / 2);
    top  = bw40 ? USED_IDX_W'(USED_40 - 1) : USED_IDX_W'(USED_20 - 1);
    return (tone != half - 1'b1) && (tone != top);
  endfunction

  // used-tone index of pilot m
  function automatic logic [USED_IDX_W-1:0] pilot_tone(logic bw40, logic [PILOT_IDX_W-1:0] m);
    logic [USED_IDX_W-1:0] tone;
    if (bw40) begin
      case (m)
        3'd0: tone = 7'd5;
        3'd1: tone = 7'd33;
        3'd2: tone = 7'd47;
        3'd3: tone = 7'd66;
        3'd4: tone = 7'd80;
        default: tone = 7'd108;
      endcase
    end else begin
      case (m)
        3'd0: tone = 7'd7;
        3'd1: tone = 7'd21;
        3'd2: tone = 7'd34;
        default: tone = 7'd48;
      endcase
    end
    return tone;
  endfunction

  // LTF sign per used tone, set where L[u] = -1
  function automatic logic [USED_40-1:0] ltf_negative();
    logic [USED_40-1:0] neg;
    for (int u = 0; u < USED_40; u++) neg[u] = pn_bit(u);
    return neg;
  endfunction

  localparam logic [USED_40-1:0] LTF_NEG = ltf_negative();

  // cover sign per stream and MTF symbol, set where P[s][i] = -1
  localparam logic [15:0] COVER_NEG = 16'b0001_1000_0100_0010;

  // house rounding shift of a signed value
  function automatic logic signed [ACC_W:0] round_shift(logic signed [ACC_W:0] x,
                                                        logic [SHIFT_W-1:0] d);
    logic signed [ACC_W+1:0] biased;
    if (d == '0) return x;
    biased = (ACC_W + 2)'(x) + ((ACC_W + 2)'(1) <<< (d - 1'b1));
    return (ACC_W + 1)'(biased >>> d);
  endfunction

  // saturation to the accumulator width
  function automatic logic signed [ACC_W-1:0] sat_acc(logic signed [ACC_W+1:0] x);
    if (x > (ACC_W + 2)'((1 <<< (ACC_W - 1)) - 1)) return ACC_W'((1 <<< (ACC_W - 1)) - 1);
    if (x < -(ACC_W + 2)'(1 <<< (ACC_W - 1))) return ACC_W'(-(1 <<< (ACC_W - 1)));
    return ACC_W'(x);
  endfunction

  // saturation to the H word width
  function automatic logic signed [H_W-1:0] sat_h(logic signed [ACC_W+1:0] x);
    if (x > (ACC_W + 2)'((1 <<< (H_W - 1)) - 1)) return H_W'((1 <<< (H_W - 1)) - 1);
    if (x < -(ACC_W + 2)'(1 <<< (H_W - 1))) return H_W'(-(1 <<< (H_W - 1)));
    return H_W'(x);
  endfunction

endpackage
