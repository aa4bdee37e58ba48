// MIMO detector

module oui_det
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // tone buffer
    input  logic                                        i_tb_sym_valid,
    input  sym_desc_t                                   i_tb_sym_desc,
    input  logic       [      EXP_W-1:0]                i_tb_sym_expo,
    output logic                                        o_tb_release,
    output logic                                        o_tb_rd_en,
    output logic       [      BIN_W-1:0]                o_tb_rd_bin,
    input  tone_word_t                                  i_tb_rd_data,
    // tracking
    input  logic                                        i_corr_valid,
    input  trk_corr_t                                   i_corr,
    // QR store
    output logic                                        o_qr_rd_en,
    output logic                                        o_qr_rd_bank,
    output logic       [ USED_IDX_W-1:0]                o_qr_rd_tone,
    input  qr_word_t                                    i_qr_rd_data,
    input  logic       [   QR_BANKS-1:0]                i_qr_ready,
    input  qr_info_t   [   QR_BANKS-1:0]                i_qr_info,
    output bank_hold_t                                  o_hold,
    // LLR output
    input  logic                                        i_credit_ret,
    output logic                                        o_llr_valid,
    output llr_beat_t                                   o_llr,
    output logic                                        o_err_valid,
    output logic       [MAX_STREAMS-1:0][ERR_OUT_W-1:0] o_err_energy
);

  localparam int ERROR_LATENCY = 3;

  // taps of the row control and their cycle after the read
  localparam int TAP_READ = 0;
  localparam int TAP_PHASE = 1;
  localparam int TAP_Z = 2;
  localparam int TAP_ROTATION = 3;
  localparam int TAP_V = 4;
  localparam int TAP_CANCELLED = 5;
  localparam int TAP_LLR = 6;
  localparam int TAPS = 7;
  localparam int TAP_AT[TAPS] = '{RD_LAT, PHASE_IN_AT, Z_AT, SC_AT, V_AT, VC_AT, LLR_AT};

  // rows issued by the control
  logic                       row_valid;
  det_meta_t                  row_meta;
  det_sym_t                   symbol;

  // row control down the pipeline
  logic                       tap_valid       [         TAPS];
  det_meta_t                  tap_meta        [         TAPS];

  // datapath
  logic                       z_valid;
  logic signed [     Z_W-1:0] z_re;
  logic signed [     Z_W-1:0] z_im;
  logic        [     D_W-1:0] level;
  logic        [     C_W-1:0] weight;
  logic        [     D_W-1:0] level_at_v;
  det_coefs_t                 coefficients;
  logic        [STREAM_W-1:0] stream;
  logic        [STREAM_W-1:0] stream_at_g;
  logic        [STREAM_W-1:0] stream_at_llr;
  logic                       sic_valid       [MAX_STREAMS+1];
  logic        [STREAM_W-1:0] sic_row         [  MAX_STREAMS];
  logic signed [     V_W-1:0] sic_re          [MAX_STREAMS+1];
  logic signed [     V_W-1:0] sic_im          [MAX_STREAMS+1];
  logic        [     D_W-1:0] sic_level       [MAX_STREAMS+1];
  det_coefs_t                 sic_coefficients[  MAX_STREAMS];
  logic signed [     V_W-1:0] cancelled_re;
  logic signed [     V_W-1:0] cancelled_im;
  det_levels_t                levels;
  det_levels_t                levels_late;
  logic        [     C_W-1:0] weight_at_g;
  logic                       phase_valid;
  logic signed [    SC_W-1:0] cosine;
  logic signed [    SC_W-1:0] sine;
  logic                       v_valid;
  logic signed [     V_W-1:0] v_re;
  logic signed [     V_W-1:0] v_im;
  logic signed [     G_W-1:0] g_re            [BITS_PER_AXIS];
  logic signed [     G_W-1:0] g_im            [BITS_PER_AXIS];
  logic                       negative_re;
  logic                       negative_im;
  logic signed [     E_W-1:0] error_re;
  logic signed [     E_W-1:0] error_im;
  logic signed [   LLR_W-1:0] llr_re          [BITS_PER_AXIS];
  logic signed [   LLR_W-1:0] llr_im          [BITS_PER_AXIS];
  logic        [ERR_SQ_W-1:0] energy;
  logic        [ERR_SQ_W-1:0] energy_at_llr;
  logic                       bpsk;

  oui_det_ctrl u_control (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tb_sym_valid(i_tb_sym_valid),
      .i_tb_sym_desc (i_tb_sym_desc),
      .i_tb_sym_expo (i_tb_sym_expo),
      .o_tb_release  (o_tb_release),
      .o_tb_rd_en    (o_tb_rd_en),
      .o_tb_rd_bin   (o_tb_rd_bin),
      .i_corr_valid  (i_corr_valid),
      .i_corr        (i_corr),
      .o_qr_rd_en    (o_qr_rd_en),
      .o_qr_rd_bank  (o_qr_rd_bank),
      .o_qr_rd_tone  (o_qr_rd_tone),
      .i_qr_ready    (i_qr_ready),
      .i_qr_info     (i_qr_info),
      .o_hold        (o_hold),
      .i_credit_ret  (i_credit_ret),
      .o_row_valid   (row_valid),
      .o_row_meta    (row_meta),
      .o_symbol      (symbol)
  );

  // carry the row control along the pipeline
  for (genvar t = 0; t < TAPS; t++) begin : g_tap
    if (t == 0) begin : g_first
      oui_delay #(
          .WIDTH($bits(det_meta_t)),
          .DEPTH(TAP_AT[0])
      ) u_delay (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(row_valid),
          .i_data (row_meta),
          .o_valid(tap_valid[0]),
          .o_data (tap_meta[0])
      );
    end else begin : g_next
      oui_delay #(
          .WIDTH($bits(det_meta_t)),
          .DEPTH(TAP_AT[t] - TAP_AT[t-1])
      ) u_delay (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(tap_valid[t-1]),
          .i_data (tap_meta[t-1]),
          .o_valid(tap_valid[t]),
          .o_data (tap_meta[t])
      );
    end
  end

  // form the row
  oui_det_row u_row (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (tap_valid[TAP_READ]),
      .i_lead        (tap_meta[TAP_READ].lead),
      .i_row         (tap_meta[TAP_READ].row),
      .i_nss_m1      (symbol.nss_m1),
      .i_modu        (symbol.modu),
      .i_tone        (i_tb_rd_data),
      .i_qr          (i_qr_rd_data),
      .o_valid       (z_valid),
      .o_z_re        (z_re),
      .o_z_im        (z_im),
      .o_d           (level),
      .o_c           (weight),
      .o_coefficients(coefficients),
      .o_stream      (stream)
  );

  // look up the tracked phase of the tone
  oui_det_phase u_phase (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tap_valid[TAP_PHASE]),
      .i_tone (tap_meta[TAP_PHASE].tone),
      .i_phase(symbol.phase),
      .i_slope(symbol.slope),
      .o_valid(phase_valid),
      .o_cos  (cosine),
      .o_sin  (sine)
  );

  // align and rotate
  oui_det_rotate u_rotate (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_valid              (z_valid),
      .i_z_re               (z_re),
      .i_z_im               (z_im),
      .i_exponent_difference(symbol.expo_diff),
      .i_cos                (cosine),
      .i_sin                (sine),
      .o_valid              (v_valid),
      .o_v_re               (v_re),
      .o_v_im               (v_im)
  );

  // hold the level spacing and the coefficients until v is ready
  oui_delay #(
      .WIDTH(D_W + $bits(det_coefs_t)),
      .DEPTH(ROT_LAT)
  ) u_level_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data ({level, coefficients}),
      .o_valid(),
      .o_data ({sic_level[0], sic_coefficients[0]})
  );

  oui_delay #(
      .WIDTH(C_W + STREAM_W),
      .DEPTH(ROT_LAT + SIC_LAT + AXIS_LAT)
  ) u_weight_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data ({weight, stream}),
      .o_valid(),
      .o_data ({weight_at_g, stream_at_g})
  );

  oui_delay #(
      .WIDTH(STREAM_W),
      .DEPTH(WEIGHT_LAT)
  ) u_stream_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data (stream_at_g),
      .o_valid(),
      .o_data (stream_at_llr)
  );

  // cancel the layers, strongest first, one stage per layer
  assign sic_valid[0] = v_valid;
  assign sic_row[0]   = tap_meta[TAP_V].row;
  assign sic_re[0]    = v_re;
  assign sic_im[0]    = v_im;

  for (genvar i = 0; i < MAX_STREAMS - 1; i++) begin : g_sic
    oui_det_sic #(
        .CARRY(MAX_STREAMS - 2 - i)
    ) u_sic (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enable      (i <= int'(symbol.nss_m1)),
        .i_layer       (STREAM_W'(int'(symbol.nss_m1) - i)),
        .i_modu        (symbol.modu),
        .i_valid       (sic_valid[i]),
        .i_row         (sic_row[i]),
        .i_v_re        (sic_re[i]),
        .i_v_im        (sic_im[i]),
        .i_d           (sic_level[i]),
        .i_coefficients(sic_coefficients[i]),
        .o_valid       (sic_valid[i+1]),
        .o_row         (sic_row[i+1]),
        .o_v_re        (sic_re[i+1]),
        .o_v_im        (sic_im[i+1]),
        .o_d           (sic_level[i+1]),
        .o_coefficients(sic_coefficients[i+1])
    );
  end

  // Delay the rows through the stage of layer 0 without arithmetic. No row lies below
  // layer 0, so that stage would subtract zero from every row.
  oui_delay #(
      .WIDTH(2 * V_W + D_W),
      .DEPTH(SIC_STAGE_LAT)
  ) u_last_layer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sic_valid[MAX_STREAMS-1]),
      .i_data ({sic_re[MAX_STREAMS-1], sic_im[MAX_STREAMS-1], sic_level[MAX_STREAMS-1]}),
      .o_valid(sic_valid[MAX_STREAMS]),
      .o_data ({sic_re[MAX_STREAMS], sic_im[MAX_STREAMS], sic_level[MAX_STREAMS]})
  );

  assign cancelled_re = sic_re[MAX_STREAMS];
  assign cancelled_im = sic_im[MAX_STREAMS];
  assign level_at_v   = sic_level[MAX_STREAMS];

  // compute the axis functions, with no Q level for BPSK
  assign bpsk         = (symbol.modu == MOD_BPSK);

  oui_det_levels u_levels (
      .i_clk        (i_clk),
      .i_d          (level_at_v),
      .o_levels     (levels),
      .o_levels_late(levels_late)
  );

  oui_det_axis u_axis_re (
      .i_clk        (i_clk),
      .i_x          (cancelled_re),
      .i_levels     (levels),
      .i_levels_late(levels_late),
      .i_modu       (symbol.modu),
      .i_no_level   (1'b0),
      .o_g          (g_re),
      .o_negative   (negative_re),
      .o_error      (error_re)
  );

  oui_det_axis u_axis_im (
      .i_clk        (i_clk),
      .i_x          (cancelled_im),
      .i_levels     (levels),
      .i_levels_late(levels_late),
      .i_modu       (symbol.modu),
      .i_no_level   (bpsk),
      .o_g          (g_im),
      .o_negative   (negative_im),
      .o_error      (error_im)
  );

  // weight each bit, the first bit of an axis is its sign bit
  for (genvar b = 0; b < BITS_PER_AXIS; b++) begin : g_bit
    oui_det_weight u_weight_re (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_g       (g_re[b]),
        .i_negative(negative_re),
        .i_odd     (b == 0),
        .i_c       (weight_at_g),
        .i_shift   (symbol.weight_shift),
        .i_scale   (symbol.llr_scale),
        .o_llr     (llr_re[b])
    );

    oui_det_weight u_weight_im (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_g       (g_im[b]),
        .i_negative(negative_im),
        .i_odd     (b == 0),
        .i_c       (weight_at_g),
        .i_shift   (symbol.weight_shift),
        .i_scale   (symbol.llr_scale),
        .o_llr     (llr_im[b])
    );
  end

  // measure the error against the decisions
  oui_det_error u_error (
      .i_clk   (i_clk),
      .i_error_re(error_re),
      .i_error_im(error_im),
      .o_energy(energy)
  );

  oui_delay #(
      .WIDTH(ERR_SQ_W),
      .DEPTH(WEIGHT_LAT - ERROR_LATENCY)
  ) u_energy_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data (energy),
      .o_valid(),
      .o_data (energy_at_llr)
  );

  oui_det_out u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (tap_valid[TAP_LLR]),
      .i_meta      (tap_meta[TAP_LLR]),
      .i_stream    (stream_at_llr),
      .i_symbol    (symbol),
      .i_llr_re    (llr_re),
      .i_llr_im    (llr_im),
      .i_energy    (energy_at_llr),
      .o_llr_valid (o_llr_valid),
      .o_llr       (o_llr),
      .o_err_valid (o_err_valid),
      .o_err_energy(o_err_energy)
  );

  // rows and coefficients after the last cancelling stage are not read
  logic unused_sic;
  assign unused_sic = ^{sic_coefficients[MAX_STREAMS-1], sic_row[MAX_STREAMS-1]};

`ifndef SYNTHESIS
  // datapath valids line up with the row control
  a_z_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) z_valid == tap_valid[TAP_Z]);

  a_phase_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_valid == tap_valid[TAP_ROTATION]);

  a_v_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) v_valid == tap_valid[TAP_V]);

  a_sic_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sic_valid[MAX_STREAMS] == tap_valid[TAP_CANCELLED]);

  // a symbol starts only once the previous one has left the pipeline
  int rows_in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rows_in_flight_r <= 0;
    else rows_in_flight_r <= rows_in_flight_r + int'(row_valid) - int'(tap_valid[TAP_LLR]);
  end

  a_symbol_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      symbol
  ) |-> (rows_in_flight_r == 0));

  // every symbol ends with exactly one last beat
  logic [$clog2(MAX_STREAMS*USED_40+1)-1:0] beat_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat_count_r <= '0;
    else if (o_llr_valid) beat_count_r <= o_llr.last ? '0 : beat_count_r + 1'b1;
  end

  a_beats_per_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_llr_valid && o_llr.last |->
      (int'(beat_count_r) + 1 == (int'(symbol.nss_m1) + 1) * (symbol.bw40 ? DATA_40 : DATA_20)));
`endif

endmodule
