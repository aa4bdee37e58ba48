// Sorted QR decomposition

module oui_sqrd
  import oui_pkg::*;
  import oui_sqrd_pkg::*;
  import oui_ready_order_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // pass request
    input  logic                         i_pass_valid,
    input  train_done_t                  i_pass,
    input  logic                         i_pass_mtf,
    input  logic        [     EXP_W-1:0] i_pass_expo,
    input  logic                         i_pass_bw40,
    input  logic                         i_pass_smooth,
    input  logic        [  USED_IDX_W:0] i_ready_cnt,
    // H read port, whose columns 1 and up will feed the sorted QR
    output logic                         o_h_rd_en,
    output logic        [USED_IDX_W-1:0] o_h_rd_tone,
    /* verilator lint_off UNUSEDSIGNAL */
    input  h_word_t                      i_h_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // noise
    input  logic                         i_sigma2_valid,
    input  logic        [  SIGMA2_W-1:0] i_sigma2,
    input  logic        [     EXP_W-1:0] i_sigma2_expo,
    input  logic        [   FLOOR_W-1:0] i_sigma2_floor,
    // banks
    input  bank_hold_t                   i_tb_hold,
    input  bank_hold_t                   i_det_hold,
    input  logic                         i_qr_rd_en,
    input  logic                         i_qr_rd_bank,
    input  logic        [USED_IDX_W-1:0] i_qr_rd_tone,
    output qr_word_t                     o_qr_rd_data,
    output logic        [  QR_BANKS-1:0] o_qr_ready,
    output qr_info_t    [  QR_BANKS-1:0] o_qr_info,
    output logic                         o_qr_done
);

  localparam int H_RD_LAT = oui_chest_pkg::H_RD_LAT;
  localparam int GAP_W = $clog2(READ_GAP);

  localparam int STREAMS = MAX_STREAMS;
  localparam int META_W = $bits(meta_t);
  localparam int SINGLE_PAY_W = META_W + $bits(h_t) * NUM_ANT;
  localparam int PAY_W = SINGLE_PAY_W;
  localparam int ID_W = 3;
  localparam int RS_TAG_W = ID_W + PAY_W;
  localparam logic [ID_W-1:0] ID_SIGMA = 3'd0;
  localparam logic [ID_W-1:0] ID_SINGLE = 3'd1;
  localparam logic [ID_W-1:0] ID_STEP = 3'd2;
  localparam int GRID_W = $clog2(GRID);

  typedef enum logic [1:0] {
    PASS_IDLE  = 2'd0,
    PASS_WAIT  = 2'd1,
    PASS_READ  = 2'd2,
    PASS_DRAIN = 2'd3
  } pass_state_e;

  pass_state_e                    state_r;
  logic        [       TAG_W-1:0] request_tag_r;
  logic        [       NSS_W-1:0] request_nss_m1_r;
  logic                           request_bank_r;
  logic                           request_mtf_r;
  logic        [       EXP_W-1:0] request_expo_r;
  logic                           request_bw40_r;
  logic                           request_smooth_r;
  logic                           begin_pass;
  logic                           complete;
  qr_info_t                       begin_info;
  logic        [    USED_IDX_W:0] count_r;
  logic        [    USED_IDX_W:0] used;
  logic        [       GAP_W-1:0] read_gap_r;
  logic        [  USED_IDX_W-1:0] next_tone_r;
  logic                           issue;
  meta_t                          rd_meta_in;
  meta_t                          rd_meta;
  logic                           rd_valid;

  // noise terms
  logic                           sigma_pending_r;
  logic        [      RS_X_W-1:0] sigma_x_r;
  logic        [       EXP_W-1:0] sigma_expo_r;
  logic                           inv_ready_r;
  logic                           held_by_older;
  logic        [      RS_Y_W-1:0] inv_m_r;
  logic        [     INV_E_W-1:0] inv_e_r;
  logic        [     SIGMA_W-1:0] sigma_r;
  logic        [      RS_Y_W-1:0] pass_inv_m_r;
  logic                           noise_valid;
  logic        [     SIGMA_W-1:0] noise_sigma;
  logic        [      RS_Y_W-1:0] noise_inv_m;
  logic        [     INV_E_W-1:0] noise_inv_e;
  logic        [    SIGMA2_W+4:0] floor_scaled;
  logic        [    SIGMA2_W+4:0] sigma2_max;

  // shared reciprocal square root
  logic                           tone_rs_valid;
  logic        [      RS_X_W-1:0] tone_rs_x;
  logic        [SINGLE_PAY_W-1:0] tone_rs_tag;
  logic                           rs_in_valid;
  logic        [      RS_X_W-1:0] rs_in_x;
  logic        [    RS_TAG_W-1:0] rs_in_tag;
  logic                           rs_valid;
  logic        [    RS_TAG_W-1:0] rs_tag;
  logic        [      RS_M_W-1:0] rs_m;
  logic        [      RS_J_W-1:0] rs_j;
  logic        [      RS_Y_W-1:0] rs_y;
  logic                           sigma_slot;

  // results
  logic                           result_valid;
  meta_t                          result_meta;
  q_t          [     NUM_ANT-1:0] result_q;
  logic        [         R_W-1:0] result_r;
  logic        [       SNR_W-1:0] result_snr;
  h_t          [     NUM_ANT-1:0] column0;

  // sorted QR
  logic                           sorted_r;
  logic        [      GRID_W-1:0] grid_r;
  logic        [         V_W-1:0] sigma_v_r;
  logic        [       NRM_W-1:0] floor_v_r;
  logic signed [             6:0] expo_difference;
  logic signed [             6:0] expo_difference1_r;
  logic signed [             6:0] expo_difference2_r;
  logic        [ V_W+SIGMA_W-1:0] sigma_up_r;
  logic        [       SIGMA_W:0] sigma_biased_r;
  logic        [     2*NRM_W-1:0] floor_up_r;
  logic        [        RS_X_W:0] floor_biased_r;
  logic                           norm_valid;
  logic        [   ROW_IDX_W-1:0] norm_idx;
  row_t                           norm_row;
  logic        [      SLOT_W-1:0] norm_pivot;
  logic        [   side_w(0)-1:0] norm_side;
  logic        [     STREAMS-1:0] step_rs_valid;
  logic        [      RS_X_W-1:0] step_rs_x          [STREAMS];
  logic        [     STREAMS-1:0] step_layer_valid;
  meta_t                          step_layer_meta    [STREAMS];
  layer_t                         step_layer         [STREAMS];

  // layer writes
  logic        [     STREAMS-1:0] wr_en;
  meta_t       [     STREAMS-1:0] wr_meta;
  layer_t      [     STREAMS-1:0] wr_layer;

  // look up the ready order of the requested tone plan
  function automatic logic [USED_IDX_W-1:0] ready_tone(logic bw40, logic smooth,
                                                       logic [USED_IDX_W:0] n);
    if (bw40) begin
      if (n >= (USED_IDX_W + 1)'(USED_40)) return '0;
      return smooth ? READY_40_SM[USED_IDX_W'(n)] : READY_40[USED_IDX_W'(n)];
    end
    if (n >= (USED_IDX_W + 1)'(USED_20)) return '0;
    return smooth ? READY_20_SM[n[5:0]] : READY_20[n[5:0]];
  endfunction

  // floor and inject sigma^2 into a free slot of the shared unit
  assign floor_scaled = (SIGMA2_W + 5)'(i_sigma2_floor) << 4;
  assign sigma2_max   = ((SIGMA2_W + 5)'(i_sigma2) > floor_scaled) ? (SIGMA2_W + 5)'(i_sigma2)
                                                                    : floor_scaled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sigma_pending_r <= 1'b0;
      sigma_x_r       <= '0;
      sigma_expo_r    <= '0;
    end else if (i_sigma2_valid) begin
      sigma_pending_r <= 1'b1;
      sigma_x_r       <= (sigma2_max == '0) ? RS_X_W'(1) : RS_X_W'(sigma2_max);
      sigma_expo_r    <= i_sigma2_expo;
    end else if (sigma_slot) begin
      sigma_pending_r <= 1'b0;
    end
  end

  // Tones and steps never ask in the same cycle, because sorted reads keep to the grid and the
  // step latency spreads the steps over it. Sigma takes any cycle left free.
  assign sigma_slot  = sigma_pending_r && !tone_rs_valid && (step_rs_valid == '0);
  assign rs_in_valid = tone_rs_valid || (step_rs_valid != '0) || sigma_slot;

  always_comb begin
    rs_in_x   = sigma_x_r;
    rs_in_tag = {ID_SIGMA, PAY_W'(0)};
    if (tone_rs_valid) begin
      rs_in_x   = tone_rs_x;
      rs_in_tag = {ID_SINGLE, PAY_W'(tone_rs_tag)};
    end
    for (int k = 0; k < STREAMS; k++) begin
      if (step_rs_valid[k]) begin
        rs_in_x   = step_rs_x[k];
        rs_in_tag = {ID_STEP + ID_W'(k), PAY_W'(0)};
      end
    end
  end

  // answer every request in one unit
  oui_sqrd_rsqrt #(
      .TAG_W(RS_TAG_W)
  ) u_rsqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rs_in_valid),
      .i_tag  (rs_in_tag),
      .i_x    (rs_in_x),
      .o_valid(rs_valid),
      .o_tag  (rs_tag),
      .o_m    (rs_m),
      .o_j    (rs_j),
      .o_y    (rs_y)
  );

  // turn sigma^2 into the noise terms
  oui_sqrd_noise u_noise (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rs_valid && (rs_tag[RS_TAG_W-1-:ID_W] == ID_SIGMA)),
      .i_m    (rs_m),
      .i_j    (rs_j),
      .i_y    (rs_y),
      .o_valid(noise_valid),
      .o_sigma(noise_sigma),
      .o_inv_m(noise_inv_m),
      .o_inv_e(noise_inv_e)
  );

  // hold the noise terms until the next header pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_ready_r <= 1'b0;
      inv_m_r     <= '0;
      inv_e_r     <= '0;
      sigma_r     <= '0;
    end else begin
      if (i_pass_valid && !i_pass_mtf) inv_ready_r <= 1'b0;
      if (noise_valid) begin
        inv_ready_r <= 1'b1;
        inv_m_r     <= noise_inv_m;
        inv_e_r     <= noise_inv_e;
        sigma_r     <= noise_sigma;
      end
    end
  end

  // sequence the passes
  assign used = request_bw40_r ? (USED_IDX_W + 1)'(USED_40) : (USED_IDX_W + 1)'(USED_20);
  // Only a symbol of another packet holds a pass off its bank. A symbol of the pass's own packet
  // waits for the pass, so counting it would deadlock when the two meet without a free cycle.
  assign held_by_older = (i_tb_hold.valid && (i_tb_hold.bank == request_bank_r) &&
                          (i_tb_hold.tag != request_tag_r)) ||
                         (i_det_hold.valid && (i_det_hold.bank == request_bank_r) &&
                          (i_det_hold.tag != request_tag_r));
  assign begin_pass = (state_r == PASS_WAIT) && !held_by_older && inv_ready_r;
  assign issue      = (state_r == PASS_READ) && (read_gap_r == '0) && (i_ready_cnt > count_r) &&
                      (!sorted_r || (grid_r == '0));
  assign complete   = sorted_r ? step_layer_valid[STREAMS-1] && step_layer_meta[STREAMS-1].last
                               : result_valid && result_meta.last;

  always_comb begin
    begin_info = '0;
    begin_info.tag = request_tag_r;
    begin_info.mtf = request_mtf_r;
    begin_info.nss_m1 = request_nss_m1_r;
    begin_info.h_expo = request_expo_r;
    begin_info.snr_shift = SNR_SHIFT_W'(signed'(int'(inv_e_r)) - 17 +
                                        2 * (int'(sigma_expo_r) - int'(request_expo_r)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= PASS_IDLE;
      request_tag_r    <= '0;
      request_nss_m1_r <= '0;
      request_bank_r   <= 1'b0;
      request_mtf_r    <= 1'b0;
      request_expo_r   <= '0;
      request_bw40_r   <= 1'b0;
      request_smooth_r <= 1'b0;
      count_r          <= '0;
      read_gap_r       <= '0;
      pass_inv_m_r     <= '0;
      sorted_r         <= 1'b0;
    end else begin
      if (i_pass_valid) begin
        request_tag_r    <= i_pass.tag;
        request_nss_m1_r <= i_pass.nss_m1;
        request_bank_r   <= i_pass.qr_bank;
        request_mtf_r    <= i_pass_mtf;
        request_expo_r   <= i_pass_expo;
        request_bw40_r   <= i_pass_bw40;
        request_smooth_r <= i_pass_smooth;
      end
      if (read_gap_r != '0) read_gap_r <= read_gap_r - 1'b1;
      case (state_r)
        PASS_IDLE: begin
          if (i_pass_valid) state_r <= PASS_WAIT;
        end
        PASS_WAIT: begin
          // hold the first read until the tone lookup has seen the cleared count
          if (begin_pass) begin
            state_r      <= PASS_READ;
            count_r      <= '0;
            read_gap_r   <= GAP_W'(2);
            pass_inv_m_r <= inv_m_r;
            sorted_r     <= (request_nss_m1_r != '0);
          end
        end
        PASS_READ: begin
          if (issue) begin
            count_r <= count_r + 1'b1;
            read_gap_r <= GAP_W'(READ_GAP - 1);
            if (count_r == used - 1'b1) state_r <= PASS_DRAIN;
          end
        end
        default: begin
          if (complete) state_r <= PASS_IDLE;
        end
      endcase
    end
  end

  // look the next tone up ahead of its read
  always_ff @(posedge i_clk) begin
    next_tone_r <= ready_tone(request_bw40_r, request_smooth_r, issue ? count_r + 1'b1 : count_r);
  end

  assign o_h_rd_en   = issue;
  assign o_h_rd_tone = next_tone_r;

  // tag each read until its word returns
  oui_delay #(
      .WIDTH(META_W),
      .DEPTH(H_RD_LAT)
  ) u_read_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .i_data (rd_meta_in),
      .o_valid(rd_valid),
      .o_data (rd_meta)
  );

  assign rd_meta_in = '{bank: request_bank_r, last: (count_r == used - 1'b1), tone: next_tone_r};

  // take column 0 as the one-stream channel
  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) column0[a] = i_h_rd_data[0][a];
  end

  // run the one-stream QR
  oui_sqrd_single #(
      .META_W(META_W)
  ) u_single (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (rd_valid && !sorted_r),
      .i_meta    (rd_meta),
      .i_h       (column0),
      .o_rs_valid(tone_rs_valid),
      .o_rs_x    (tone_rs_x),
      .o_rs_tag  (tone_rs_tag),
      .i_rs_valid(rs_valid && (rs_tag[RS_TAG_W-1-:ID_W] == ID_SINGLE)),
      .i_rs_tag  (rs_tag[SINGLE_PAY_W-1:0]),
      .i_rs_m    (rs_m),
      .i_rs_j    (rs_j),
      .i_rs_y    (rs_y),
      .i_inv_m   (pass_inv_m_r),
      .o_valid   (result_valid),
      .o_meta    (result_meta),
      .o_q       (result_q),
      .o_r       (result_r),
      .o_snr     (result_snr)
  );

  // count the read grid of the sorted QR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) grid_r <= '0;
    else grid_r <= grid_r + 1'b1;
  end

  // Scale sigma and its floor to the pass exponent over three stages. No hold is needed,
  // because a pass reads its first tone well after either input changes, and the stages are
  // the exponent difference, the shifts up with the biases, and the shifts down with the clamps.
  assign expo_difference = 7'(signed'({1'b0, sigma_expo_r})) - 7'(signed'({1'b0, request_expo_r}));

  always_ff @(posedge i_clk) begin
    expo_difference1_r <= expo_difference;
    expo_difference2_r <= expo_difference1_r;
    sigma_up_r <= (V_W + SIGMA_W)'(sigma_r) << (expo_difference1_r - 7'sd2);
    sigma_biased_r <= (SIGMA_W + 1)'(sigma_r) + rs_bias_sigma(6'(7'sd2 - expo_difference1_r));
    floor_up_r <= (2 * NRM_W)'(sigma_x_r) << (2 * expo_difference1_r);
    floor_biased_r <= (RS_X_W + 1)'(sigma_x_r) + rs_bias_floor(6'(-2 * expo_difference1_r));
  end

  always_ff @(posedge i_clk) begin
    if (expo_difference2_r >= 7'sd2) begin
      sigma_v_r <= (sigma_up_r > (V_W + SIGMA_W)'((1 << (V_W - 1)) - 1))
                   ? V_W'((1 << (V_W - 1)) - 1) : V_W'(sigma_up_r);
    end else begin
      sigma_v_r <= V_W'(SIGMA_W'(sigma_biased_r >> 6'(7'sd2 - expo_difference2_r)));
    end
    if (expo_difference2_r >= 7'sd0) begin
      floor_v_r <= (floor_up_r > (2 * NRM_W)'({NRM_W{1'b1}})) ? {NRM_W{1'b1}} : NRM_W'(floor_up_r);
    end else begin
      floor_v_r <= NRM_W'(floor_biased_r >> 6'(-2 * expo_difference2_r));
    end
  end

  // form the augmented rows and their norms
  oui_sqrd_norm u_norm (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (rd_valid && sorted_r),
      .i_meta   (rd_meta),
      .i_nss_m1 (request_nss_m1_r),
      .i_h      (i_h_rd_data),
      .i_sigma_v(sigma_v_r),
      .o_valid  (norm_valid),
      .o_row_idx(norm_idx),
      .o_row    (norm_row),
      .o_pivot  (norm_pivot),
      .o_side   (norm_side)
  );

  // Chain one stage group per column step. Step k holds the MAX_STREAMS - k columns that are
  // left, and passes all but its pivot on.
  for (genvar k = 0; k < STREAMS; k++) begin : g_step
    localparam int WIDTH = STREAMS - k;
    localparam int OUT_WIDTH = (WIDTH > 1) ? WIDTH - 1 : 1;

    logic                     valid;
    logic [    ROW_IDX_W-1:0] idx;
    v_t   [        WIDTH-1:0] row;
    logic [       SLOT_W-1:0] pivot;
    logic [    side_w(k)-1:0] side;
    // The last step passes no rows on.
    /* verilator lint_off UNUSEDSIGNAL */
    logic                     out_valid;
    logic [    ROW_IDX_W-1:0] out_idx;
    v_t   [    OUT_WIDTH-1:0] out_row;
    logic [       SLOT_W-1:0] out_pivot;
    logic [side_w(k + 1)-1:0] out_side;
    /* verilator lint_on UNUSEDSIGNAL */

    if (k == 0) begin : g_first
      assign valid = norm_valid;
      assign idx   = norm_idx;
      assign row   = norm_row;
      assign pivot = norm_pivot;
      assign side  = norm_side;
    end else begin : g_next
      assign valid = g_step[k-1].out_valid;
      assign idx   = g_step[k-1].out_idx;
      assign row   = g_step[k-1].out_row;
      assign pivot = g_step[k-1].out_pivot;
      assign side  = g_step[k-1].out_side;
    end

    oui_sqrd_step #(
        .STEP(k)
    ) u_step (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_floor_v    (floor_v_r),
        .i_inv_m      (pass_inv_m_r),
        .i_valid      (valid),
        .i_row_idx    (idx),
        .i_row        (row),
        .i_pivot      (pivot),
        .i_side       (side),
        .o_rs_valid   (step_rs_valid[k]),
        .o_rs_x       (step_rs_x[k]),
        .i_rs_valid   (rs_valid && (rs_tag[RS_TAG_W-1-:ID_W] == ID_STEP + ID_W'(k))),
        .i_rs_m       (rs_m),
        .i_rs_j       (rs_j),
        .i_rs_y       (rs_y),
        .o_valid      (out_valid),
        .o_row_idx    (out_idx),
        .o_row        (out_row),
        .o_pivot      (out_pivot),
        .o_side       (out_side),
        .o_layer_valid(step_layer_valid[k]),
        .o_layer_meta (step_layer_meta[k]),
        .o_layer      (step_layer[k])
    );
  end

  // write layers from the one-stream path or the column steps
  always_comb begin
    for (int l = 0; l < STREAMS; l++) begin
      wr_en[l]    = sorted_r ? step_layer_valid[l] : result_valid;
      wr_meta[l]  = sorted_r ? step_layer_meta[l] : result_meta;
      wr_layer[l] = step_layer[l];
      if (!sorted_r) begin
        wr_layer[l]       = '0;
        wr_layer[l].order = STREAM_W'(l);
        if (l == 0) begin
          wr_layer[l].q      = result_q;
          wr_layer[l].r_diag = result_r;
          wr_layer[l].r_gain = result_r;
          wr_layer[l].snr    = result_snr;
        end
      end
    end
  end

  // keep the layers in two banks
  oui_sqrd_store u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_begin     (begin_pass),
      .i_begin_bank(request_bank_r),
      .i_begin_info(begin_info),
      .i_complete  (complete),
      .i_wr_en     (wr_en),
      .i_wr_meta   (wr_meta),
      .i_wr_layer  (wr_layer),
      .i_rd_en     (i_qr_rd_en),
      .i_rd_bank   (i_qr_rd_bank),
      .i_rd_tone   (i_qr_rd_tone),
      .o_rd_data   (o_qr_rd_data),
      .o_ready     (o_qr_ready),
      .o_info      (o_qr_info),
      .o_done      (o_qr_done)
  );

  // form the biases of the house rounding of unsigned values by d
  function automatic logic [SIGMA_W:0] rs_bias_sigma(logic [5:0] d);
    if (d == '0) return '0;
    return (SIGMA_W + 1)'(1) << (d - 1'b1);
  endfunction

  function automatic logic [RS_X_W:0] rs_bias_floor(logic [5:0] d);
    if (d == '0) return '0;
    return (RS_X_W + 1)'(1) << (d - 1'b1);
  endfunction

`ifndef SYNTHESIS
  // the shared unit gets one request at a time
  a_rsqrt_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {tone_rs_valid, step_rs_valid}
  ));

  // a header pass averages the two long symbols
  a_header_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pass_valid && !i_pass_mtf) |-> (i_pass.n_ltf_log2 == 2'd1));

  // one pass at a time
  a_one_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_valid |-> (state_r == PASS_IDLE));

  // no symbol of another packet takes the bank while a pass writes it
  a_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == PASS_READ) || (state_r == PASS_DRAIN)) |-> !held_by_older);

  // reads are spaced for the smoothing reads of oui_chest
  a_read_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |=> !issue [* 3]);

  // a sigma job waits at most one cycle for its slot
  a_sigma_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sigma_pending_r |=> !sigma_pending_r || $past(
      i_sigma2_valid
  ));

  // results arrive only while a pass runs
  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_valid |-> (state_r == PASS_READ) || (state_r == PASS_DRAIN));

  // a pass request held off by another packet's symbol
  c_pass_bank_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == PASS_WAIT) && held_by_older);
`endif

endmodule
