// Tracker tables and types

package oui_trk_pkg;

  import oui_pkg::*;

  // datapath widths
  localparam int Y_W = TONE_W;
  localparam int X_W = H_W + 2;
  localparam int PAIR_W = H_W + 1;
  localparam int PROD_W = Y_W + X_W + 1;
  localparam int ACC_W = 40;
  localparam int CORDIC_W = 24;
  localparam int CORDIC_ITER = 14;
  localparam int SHIFT_W = $clog2(ACC_W);
  localparam int PN_LEN = 127;
  localparam int PN_IDX_W = 7;

  // fit and loop widths
  localparam int K_W = TONE_NUM_W;
  localparam int SR_W = ANGLE_W + 3;
  localparam int SK_W = ANGLE_W + K_W + 2;
  localparam int WEIGHT_W = 16;
  localparam int FINE_W = NCO_W;
  localparam int FINE_SHIFT = FINE_W - ANGLE_W;
  localparam int RN_W = 10;
  localparam int GAIN_W = 2;
  localparam int TRIM_LEAD = 140;
  localparam int TRIM_SPAN_X2 = 151;

  typedef logic [PN_LEN-1:0] pn_table_t;
  typedef logic [MAX_PILOTS-1:0][MAX_STREAMS-1:0] psi_table_t;
  typedef logic [MAX_PILOTS-1:0][BIN_W-1:0] pilot_bins_t;
  typedef logic signed [MAX_PILOTS-1:0][K_W-1:0] pilot_tones_t;

  // PN sequence c[n], n = 0 to 126
  function automatic pn_table_t make_pn();
    pn_table_t table_bits;
    for (int n = 0; n < PN_LEN; n++) table_bits[n] = pn_bit(n);
    return table_bits;
  endfunction

  // pilot sign psi[s][m], set where the value is -1
  function automatic psi_table_t make_psi();
    psi_table_t neg;
    for (int m = 0; m < MAX_PILOTS; m++) begin
      for (int s = 0; s < MAX_STREAMS; s++) neg[m][s] = pn_bit((16 * s + 3 * m + 64) % PN_LEN);
    end
    return neg;
  endfunction

  // FFT bins of the pilots in ascending tone order
  function automatic pilot_bins_t make_pilot_bins(bit bw40);
    pilot_bins_t bin_list;
    int m;
    bin_list = '0;
    m = 0;
    for (int k = -FFT_N / 2; k < FFT_N / 2; k++) begin
      if (is_pilot(bw40, k) && (m < MAX_PILOTS)) begin
        bin_list[m] = BIN_W'(tone_to_bin(k));
        m++;
      end
    end
    return bin_list;
  endfunction

  // signed tone numbers of the pilots in ascending order
  function automatic pilot_tones_t make_pilot_tones(bit bw40);
    pilot_tones_t tone_list;
    int m;
    tone_list = '0;
    m = 0;
    for (int k = -FFT_N / 2; k < FFT_N / 2; k++) begin
      if (is_pilot(bw40, k) && (m < MAX_PILOTS)) begin
        tone_list[m] = K_W'(k);
        m++;
      end
    end
    return tone_list;
  endfunction

  // least-squares weights round(2^16 / P) and round(2^24 / sum k^2)
  function automatic int fit_weight_phase(bit bw40);
    int num;
    num = bw40 ? PILOTS_40 : PILOTS_20;
    return (2 * (1 << 16) + num) / (2 * num);
  endfunction

  function automatic int fit_weight_slope(bit bw40);
    int sum_k2;
    sum_k2 = 0;
    for (int k = -FFT_N / 2; k < FFT_N / 2; k++) begin
      if (is_pilot(bw40, k)) sum_k2 += k * k;
    end
    return (2 * (1 << 24) + sum_k2) / (2 * sum_k2);
  endfunction

  // symbol length reciprocal round(2^16 / (G + 128))
  function automatic int symbol_recip(int gi);
    return (2 * (1 << 16) + gi + FFT_N) / (2 * (gi + FFT_N));
  endfunction

  localparam pn_table_t PN = make_pn();
  localparam psi_table_t PSI_NEG = make_psi();
  localparam pilot_bins_t PILOT_BINS_40 = make_pilot_bins(1'b1);
  localparam pilot_bins_t PILOT_BINS_20 = make_pilot_bins(1'b0);
  localparam pilot_tones_t PILOT_TONES_40 = make_pilot_tones(1'b1);
  localparam pilot_tones_t PILOT_TONES_20 = make_pilot_tones(1'b0);
  localparam int WA_40 = fit_weight_phase(1'b1);
  localparam int WA_20 = fit_weight_phase(1'b0);
  localparam int WB_40 = fit_weight_slope(1'b1);
  localparam int WB_20 = fit_weight_slope(1'b0);
  localparam int RN_SHORT = symbol_recip(GI_SHORT);
  localparam int RN_LONG = symbol_recip(GI_LONG);

  // symbol fields kept while its pilots are correlated
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    sym_kind_e            kind;
    logic [SYM_IDX_W-1:0] idx;
    logic [NSS_W-1:0]     nss_m1;
    logic                 bw40;
    logic                 pol_neg;
  } trk_sym_t;

endpackage
