// Column step of the sorted QR

module oui_sqrd_step
  import oui_pkg::*;
  import oui_sqrd_pkg::*;
#(
    parameter  int STEP       = 0,
    localparam int WIDTH      = MAX_STREAMS - STEP,
    localparam int OUT_WIDTH  = (WIDTH > 1) ? WIDTH - 1 : 1,
    localparam int SIDE_W     = side_w(STEP),
    localparam int OUT_SIDE_W = side_w(STEP + 1)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // pass constants
    input  logic   [     NRM_W-1:0] i_floor_v,
    input  logic   [    RS_Y_W-1:0] i_inv_m,
    // rows in
    input  logic                    i_valid,
    input  logic   [ ROW_IDX_W-1:0] i_row_idx,
    input  v_t     [     WIDTH-1:0] i_row,
    input  logic   [    SLOT_W-1:0] i_pivot,
    input  logic   [    SIDE_W-1:0] i_side,
    // shared reciprocal square root
    output logic                    o_rs_valid,
    output logic   [    RS_X_W-1:0] o_rs_x,
    input  logic                    i_rs_valid,
    input  logic   [    RS_M_W-1:0] i_rs_m,
    input  logic   [    RS_J_W-1:0] i_rs_j,
    input  logic   [    RS_Y_W-1:0] i_rs_y,
    // rows out, the pivot dropped
    output logic                    o_valid,
    output logic   [ ROW_IDX_W-1:0] o_row_idx,
    output v_t     [ OUT_WIDTH-1:0] o_row,
    output logic   [    SLOT_W-1:0] o_pivot,
    output logic   [OUT_SIDE_W-1:0] o_side,
    // layer of the QR store
    output logic                    o_layer_valid,
    output meta_t                   o_layer_meta,
    output layer_t                  o_layer
);

  localparam int OTHERS = WIDTH - 1;
  localparam int OTHER_N = (OTHERS > 0) ? OTHERS : 1;
  localparam int CMUL_PRODUCT_W = V_W + V_W + 1;
  localparam int SQUARE_V_W = 2 * V_W;
  localparam int BUFFER_DEPTH = 32;
  localparam int BUFFER_ADDR_W = 5;
  localparam int BUFFER_DELAY = 27;
  localparam int SIDE_DEPTH = 64;
  localparam int SIDE_ADDR_W = 6;
  localparam int SIDE_DELAY = 33;
  localparam int CMUL_LAT = 3;
  localparam int TAP_R = 29;
  localparam int G_BIASED_W = V_W + RS_Y_W + 3;
  localparam int G_LOW_W = 8;
  localparam int UPDATE_W = RV_W + G_W + 1;
  localparam int SQUARE_W = 2 * RV_W;
  localparam int ROW_W = $bits(v_t) * WIDTH;
  localparam int SIDE_TONE_W = $bits(tone_side_t);
  localparam int COLUMN_W = column_w(STEP);
  localparam int OUT_COLUMN_W = column_w(STEP + 1);
  localparam int COLUMN_T_W = $bits(column_t);
  localparam int RV_T_W = $bits(rv_t);
  localparam int INDEXED_ROW_W = ROW_IDX_W + ROW_W;

  typedef logic [COLUMN_W-1:0] position_t;

  // Register and accumulate the input. Row r of a tone enters in cycle r and leaves in cycle
  // r + 38. The last row is accumulated into P in cycle 12, and the shared unit is asked in
  // cycle 13 and answers in cycle R = 30.
  logic        [        SLOT_W-1:0]             pivot_held_r;
  logic        [        SLOT_W-1:0]             pivot;
  v_t          [         WIDTH-1:0]             row_permuted;
  position_t   [         WIDTH-1:0]             side_positions;
  position_t   [         WIDTH-1:0]             side_permuted;
  logic                                         row_valid_r;
  logic        [     ROW_IDX_W-1:0]             row_idx_r;
  v_t          [         WIDTH-1:0]             row_r;
  logic        [        SIDE_W-1:0]             side_in_r;
  logic        [       OTHER_N-1:0]             done_hold_r;
  logic                                         active_hold_r;
  logic        [       OTHER_N-1:0]             row_done;
  logic                                         row_active;
  logic                                         product_valid;
  logic        [     ROW_IDX_W-1:0]             product_idx;
  logic        [       OTHER_N-1:0]             product_done;
  logic                                         product_active;
  logic signed [    SQUARE_V_W-1:0]             pivot_square    [2];
  logic signed [CMUL_PRODUCT_W-1:0]             pivot_product_r;
  logic        [       OTHER_N-1:0]             tone_done_r;
  logic                                         tone_active_r;
  p_t                                           pivot_sum_r;
  p_t          [       OTHER_N-1:0][       1:0] p_sum;
  logic                                         p_done_r;

  // per-tone terms
  logic                                         layer_active;
  logic        [           R_W-1:0]             r_diag;
  logic        [           R_W-1:0]             r_gain;
  logic        [         SNR_W-1:0]             snr;
  // The last step has no other column and leaves these unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       OTHER_N-1:0]             answer_done;
  rv_t         [       OTHER_N-1:0]             rv;
  logic        [       OTHER_N-1:0][SQUARE_W:0] rv_square;
  /* verilator lint_on UNUSEDSIGNAL */

  // buffers
  logic        [ BUFFER_ADDR_W-1:0]             row_count_r;
  logic        [   SIDE_ADDR_W-1:0]             side_count_r;
  logic        [         ROW_W-1:0]             row_data;
  logic        [        SIDE_W-1:0]             side_data;
  logic        [        SIDE_W-1:0]             side_r;
  position_t   [         WIDTH-1:0]             side_position;
  logic                                         stage6_valid;
  logic        [     ROW_IDX_W-1:0]             stage6_idx;
  logic                                         side_first;
  logic        [        SIDE_W-1:0]             side_held_r;
  position_t   [         WIDTH-1:0]             held_position;
  // Typed views of the side data. Each reads only some of its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  tone_side_t                                   in_tone;
  column_t     [         WIDTH-1:0]             in_column;
  column_t     [         WIDTH-1:0]             side_column;
  tone_side_t                                   held_tone;
  column_t     [         WIDTH-1:0]             held_column;
  /* verilator lint_on UNUSEDSIGNAL */

  // rows through the update, stage k in cycle R + k for row 0
  logic                                         stage0_valid;
  logic        [     ROW_IDX_W-1:0]             stage0_idx;
  v_t          [         WIDTH-1:0]             stage0_row_r;
  logic        [        RS_Y_W-1:0]             stage0_y;
  logic        [        RS_J_W-1:0]             stage0_j;
  logic signed [    G_BIASED_W-1:0]             g_low_r         [2];
  logic signed [    G_BIASED_W-1:0]             g_high_r        [2];
  logic signed [    G_BIASED_W-1:0]             g_biased_r      [2];
  logic        [        RS_J_W-1:0]             g_j_r           [2];
  logic                                         stage3_valid;
  logic        [     ROW_IDX_W-1:0]             stage3_idx;
  logic signed [           G_W-1:0]             g_r             [2];
  logic                                         stage4_valid;
  logic        [     ROW_IDX_W-1:0]             stage4_idx;
  logic        [        RS_Y_W-1:0]             first_y_r;
  logic        [        RS_J_W-1:0]             first_j_r;

  // layer
  q_t          [       NUM_ANT-1:0]             q_column_r;
  logic                                         layer_valid_r;
  layer_t                                       layer_r;
  meta_t                                        layer_meta_r;

  // hold the pivot of the tone for its later rows
  assign pivot = (i_row_idx == '0) ? i_pivot : pivot_held_r;

  always_ff @(posedge i_clk) begin
    if (i_valid && (i_row_idx == '0)) pivot_held_r <= i_pivot;
  end

  // Move the pivot to position 0 and the other columns, in order, behind it. The pivot index is
  // known, so each position is a plain multiplexer.
  assign side_positions = i_side[SIDE_W-1:SIDE_TONE_W];

  always_comb begin
    row_permuted[0]  = i_row[0];
    side_permuted[0] = side_positions[0];
    for (int i = 1; i < WIDTH; i++) begin
      if (pivot == SLOT_W'(i)) begin
        row_permuted[0]  = i_row[i];
        side_permuted[0] = side_positions[i];
      end
    end
    for (int i = 1; i < WIDTH; i++) begin
      if (SLOT_W'(i - 1) < pivot) begin
        row_permuted[i]  = i_row[i-1];
        side_permuted[i] = side_positions[i-1];
      end else begin
        row_permuted[i]  = i_row[i];
        side_permuted[i] = side_positions[i];
      end
    end
  end

  // register the permuted rows and the side data of the tone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
      row_idx_r   <= '0;
    end else begin
      row_valid_r <= i_valid;
      row_idx_r   <= i_row_idx;
    end
  end

  always_ff @(posedge i_clk) row_r <= row_permuted;

  always_ff @(posedge i_clk) begin
    if (i_valid && (i_row_idx == '0)) side_in_r <= {side_permuted, i_side[SIDE_TONE_W-1:0]};
  end

  // take the done marks and the activity with the first row
  assign in_tone = tone_side_t'(side_in_r[SIDE_TONE_W-1:0]);

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      in_column[i] = column_t'(side_in_r[SIDE_TONE_W+i*COLUMN_W+:COLUMN_T_W]);
    end
  end

  always_comb begin
    row_done = '0;
    for (int i = 0; i < OTHERS; i++) row_done[i] = in_column[i+1].done;
    row_active = int'(in_tone.nss_m1) >= STEP;
    if (row_idx_r != '0) begin
      row_done   = done_hold_r;
      row_active = active_hold_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_valid_r && (row_idx_r == '0)) begin
      done_hold_r   <= row_done;
      active_hold_r <= row_active;
    end
  end

  // accumulate the pivot norm and conj(a_p) a_s over the rows
  for (genvar c = 0; c < 2; c++) begin : g_pivot_square
    oui_sqrd_mul #(
        .A_W(V_W),
        .B_W(V_W),
        .A_SIGNED(1'b1),
        .B_SIGNED(1'b1)
    ) u_square (
        .i_clk(i_clk),
        .i_a  ((c == 0) ? row_r[0].re : row_r[0].im),
        .i_b  ((c == 0) ? row_r[0].re : row_r[0].im),
        .o_p  (pivot_square[c])
    );
  end

  always_ff @(posedge i_clk) begin
    pivot_product_r <= CMUL_PRODUCT_W'(pivot_square[0]) + CMUL_PRODUCT_W'(pivot_square[1]);
  end

  for (genvar i = 0; i < OTHERS; i++) begin : g_acc
    logic signed [CMUL_PRODUCT_W-1:0] product_re;
    logic signed [CMUL_PRODUCT_W-1:0] product_im;
    p_t                               sum_re_r;
    p_t                               sum_im_r;

    oui_sqrd_cmul #(
        .A_W (V_W),
        .B_W (V_W),
        .CONJ(1'b1)
    ) u_cmul (
        .i_clk (i_clk),
        .i_a_re(row_r[i+1].re),
        .i_a_im(row_r[i+1].im),
        .i_b_re(row_r[0].re),
        .i_b_im(row_r[0].im),
        .o_p_re(product_re),
        .o_p_im(product_im)
    );

    // Reset the sums because a mapped adder need not mask the old sum with the first row.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sum_re_r <= '0;
        sum_im_r <= '0;
      end else if (product_valid) begin
        sum_re_r <= ((product_idx == '0) ? '0 : sum_re_r)
                    + {{(P_W - CMUL_PRODUCT_W){product_re[CMUL_PRODUCT_W-1]}}, product_re};
        sum_im_r <= ((product_idx == '0) ? '0 : sum_im_r)
                    + {{(P_W - CMUL_PRODUCT_W){product_im[CMUL_PRODUCT_W-1]}}, product_im};
      end
    end

    assign p_sum[i] = {sum_im_r, sum_re_r};
  end

  if (OTHERS == 0) begin : g_pivot_only
    assign p_sum = '0;
  end

  oui_delay #(
      .WIDTH(ROW_IDX_W + OTHER_N + 1),
      .DEPTH(CMUL_LAT)
  ) u_product_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(row_valid_r),
      .i_data ({row_idx_r, row_done, row_active}),
      .o_valid(product_valid),
      .o_data ({product_idx, product_done, product_active})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p_done_r <= 1'b0;
    else p_done_r <= product_valid && (product_idx == ROW_IDX_W'(ROWS - 1));
  end

  always_ff @(posedge i_clk) begin
    if (product_valid && (product_idx == ROW_IDX_W'(ROWS - 1))) begin
      tone_done_r   <= product_done;
      tone_active_r <= product_active;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pivot_sum_r <= '0;
    else if (product_valid)
      pivot_sum_r <= ((product_idx == '0) ? '0 : pivot_sum_r)
                     + {{(P_W - CMUL_PRODUCT_W){pivot_product_r[CMUL_PRODUCT_W-1]}}, pivot_product_r};
  end

  // form the per-tone terms with the shared unit
  oui_sqrd_coef #(
      .OTHERS(OTHERS)
  ) u_coef (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_floor_v     (i_floor_v),
      .i_inv_m       (i_inv_m),
      .i_valid       (p_done_r),
      .i_pivot_norm  (pivot_sum_r),
      .i_p           (p_sum),
      .i_done        (tone_done_r),
      .i_active      (tone_active_r),
      .o_rs_valid    (o_rs_valid),
      .o_rs_x        (o_rs_x),
      .i_rs_valid    (i_rs_valid),
      .i_rs_m        (i_rs_m),
      .i_rs_j        (i_rs_j),
      .i_rs_y        (i_rs_y),
      .o_done        (answer_done),
      .o_layer_active(layer_active),
      .o_rv          (rv),
      .o_r_diag      (r_diag),
      .o_r_gain      (r_gain),
      .o_snr         (snr),
      .o_rv_square   (rv_square)
  );

  // delay the rows in RAM until their update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_count_r  <= '0;
      side_count_r <= '0;
    end else begin
      row_count_r  <= row_count_r + 1'b1;
      side_count_r <= side_count_r + 1'b1;
    end
  end

  oui_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(ROW_W)
  ) u_rows (
      .i_clk    (i_clk),
      .i_wr_en  (row_valid_r && i_rst_n),
      .i_wr_addr(row_count_r),
      .i_wr_data(row_r),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(row_count_r - BUFFER_ADDR_W'(BUFFER_DELAY)),
      .o_rd_data(row_data)
  );

  oui_ram_1r1w #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(SIDE_W)
  ) u_side (
      .i_clk    (i_clk),
      .i_wr_en  (row_valid_r && (row_idx_r == '0) && i_rst_n),
      .i_wr_addr(side_count_r),
      .i_wr_data(side_in_r),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(side_count_r - SIDE_ADDR_W'(SIDE_DELAY)),
      .o_rd_data(side_data)
  );

  always_ff @(posedge i_clk) begin
    stage0_row_r <= row_data;
    side_r       <= side_data;
  end

  assign side_position = side_r[SIDE_W-1:SIDE_TONE_W];

  always_comb begin
    for (int i = 0; i < WIDTH; i++) side_column[i] = column_t'(side_position[i][COLUMN_T_W-1:0]);
  end

  // The side RAM is read in every cycle, so side_r holds the tone for R + 6 only. Keep it for
  // the layer and the next step.
  always_ff @(posedge i_clk) begin
    if (side_first) side_held_r <= side_r;
  end

  assign held_tone     = tone_side_t'(side_held_r[SIDE_TONE_W-1:0]);
  assign held_position = side_held_r[SIDE_W-1:SIDE_TONE_W];

  always_comb begin
    for (int i = 0; i < WIDTH; i++) held_column[i] = column_t'(held_position[i][COLUMN_T_W-1:0]);
  end

  // carry row valid and index to the shared unit answer
  oui_delay #(
      .WIDTH(ROW_IDX_W),
      .DEPTH(TAP_R)
  ) u_answer_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(row_valid_r),
      .i_data (row_idx_r),
      .o_valid(stage0_valid),
      .o_data (stage0_idx)
  );

  // latch the update parameters with the first row
  always_ff @(posedge i_clk) begin
    if (stage0_valid && (stage0_idx == '0)) begin
      first_y_r <= i_rs_y;
      first_j_r <= i_rs_j;
    end
  end

  // Form g = sat(rs(2 a[r][p] y, j), 18) in R + 1 to R + 3. The partial products of a[r][p]
  // and the low and high part of 2 y come first, the rounding bias riding on the low one, then
  // their shifted sum, then the shift and the clamp.
  assign stage0_y = (stage0_idx == '0) ? i_rs_y : first_y_r;
  assign stage0_j = (stage0_idx == '0) ? i_rs_j : first_j_r;

  always_ff @(posedge i_clk) begin
    logic signed [V_W-1:0] a[2];
    logic [RS_Y_W:0] y2;
    a[0] = stage0_row_r[0].re;
    a[1] = stage0_row_r[0].im;
    y2   = {stage0_y, 1'b0};
    for (int c = 0; c < 2; c++) begin
      g_low_r[c] <= G_BIASED_W'(a[c]) * $signed(
          G_BIASED_W'(y2[G_LOW_W-1:0])
      ) + ((stage0_j == '0) ? '0 : (G_BIASED_W'(1) <<< (stage0_j - 1'b1)));
      g_high_r[c] <= G_BIASED_W'(a[c]) * $signed(G_BIASED_W'(y2[RS_Y_W:G_LOW_W]));
    end
    g_j_r[0] <= stage0_j;
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) g_biased_r[c] <= (g_high_r[c] <<< G_LOW_W) + g_low_r[c];
    g_j_r[1] <= g_j_r[0];
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) g_r[c] <= sat_g(g_biased_r[c] >>> g_j_r[1]);
  end

  oui_delay #(
      .WIDTH(ROW_IDX_W),
      .DEPTH(3)
  ) u_stage3_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage0_valid),
      .i_data (stage0_idx),
      .o_valid(stage3_valid),
      .o_data (stage3_idx)
  );

  oui_delay #(
      .WIDTH(ROW_IDX_W),
      .DEPTH(1)
  ) u_stage4_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage3_valid),
      .i_data (stage3_idx),
      .o_valid(stage4_valid),
      .o_data (stage4_idx)
  );

  oui_delay #(
      .WIDTH(ROW_IDX_W),
      .DEPTH(CMUL_LAT - 1)
  ) u_stage6_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage4_valid),
      .i_data (stage4_idx),
      .o_valid(stage6_valid),
      .o_data (stage6_idx)
  );

  assign side_first = stage6_valid && (stage6_idx == '0);

  // update the other columns and pass them on
  if (OTHERS > 0) begin : g_update
    logic signed [  UPDATE_W-1:0]            update_re        [OTHERS];
    logic signed [  UPDATE_W-1:0]            update_im        [OTHERS];
    logic signed [ UPDATE_W-16:0]            term_r           [OTHERS] [2];
    logic        [    OTHERS-1:0]            first_keep_r;
    rv_t         [    OTHERS-1:0]            first_rv_r;
    logic        [    OTHERS-1:0]            keep_held_r;
    logic        [    OTHERS-1:0]            keep;
    logic        [    OTHERS-1:0][NRM_W-1:0] norm_downdated_r;
    logic                                    stage7_valid;
    logic        [ ROW_IDX_W-1:0]            stage7_idx;
    v_t          [     WIDTH-1:0]            stage7_row;
    logic                                    out_valid_r;
    logic        [ ROW_IDX_W-1:0]            out_idx_r;
    v_t          [    OTHERS-1:0]            out_row_r;
    logic        [    SLOT_W-1:0]            out_pivot_r;
    logic        [OUT_SIDE_W-1:0]            out_side_r;

    always_ff @(posedge i_clk) begin
      if (stage0_valid && (stage0_idx == '0)) first_keep_r <= ~answer_done[OTHERS-1:0];
      if (stage3_valid && (stage3_idx == '0)) first_rv_r <= rv[OTHERS-1:0];
    end

    // form r q for every other column in R + 4 to R + 6
    for (genvar i = 0; i < OTHERS; i++) begin : g_column
      oui_sqrd_cmul #(
          .A_W (RV_W),
          .B_W (G_W),
          .CONJ(1'b0)
      ) u_cmul (
          .i_clk (i_clk),
          .i_a_re((stage3_idx == '0) ? rv[i].re : first_rv_r[i].re),
          .i_a_im((stage3_idx == '0) ? rv[i].im : first_rv_r[i].im),
          .i_b_re(g_r[0]),
          .i_b_im(g_r[1]),
          .o_p_re(update_re[i]),
          .o_p_im(update_im[i])
      );
    end


    oui_delay #(
        .WIDTH(INDEXED_ROW_W),
        .DEPTH(7)
    ) u_stage7_delay (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(stage0_valid),
        .i_data ({stage0_idx, stage0_row_r}),
        .o_valid(stage7_valid),
        .o_data ({stage7_idx, stage7_row})
    );

    // round the products in R + 7
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < OTHERS; i++) begin
        term_r[i][0] <= (UPDATE_W - 15)'((update_re[i] + UPDATE_W'(1 << 15)) >>> 16);
        term_r[i][1] <= (UPDATE_W - 15)'((update_im[i] + UPDATE_W'(1 << 15)) >>> 16);
      end
    end

    // subtract them from the rows in R + 8
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r <= 1'b0;
        out_idx_r   <= '0;
      end else begin
        out_valid_r <= stage7_valid;
        out_idx_r   <= stage7_idx;
      end
    end

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < OTHERS; i++) begin
        if (keep[i]) begin
          out_row_r[i].re <= sat_v((V_W + 2)'(stage7_row[i+1].re) - (V_W + 2)'(term_r[i][0]));
          out_row_r[i].im <= sat_v((V_W + 2)'(stage7_row[i+1].im) - (V_W + 2)'(term_r[i][1]));
        end else begin
          out_row_r[i] <= '0;
        end
      end
    end

    assign keep = (stage7_idx == '0) ? first_keep_r : keep_held_r;

    always_ff @(posedge i_clk) begin
      if (stage7_valid && (stage7_idx == '0)) keep_held_r <= first_keep_r;
    end

    // downdate the norms that travelled with the tone in R + 6
    always_ff @(posedge i_clk) begin
      if (side_first) begin
        for (int i = 0; i < OTHERS; i++) begin
          if (NRM_W'(rv_square[i]) >= side_column[i+1].norm) norm_downdated_r[i] <= '0;
          else norm_downdated_r[i] <= side_column[i+1].norm - NRM_W'(rv_square[i]);
        end
      end
    end

    // pass the other columns on with their rv, picking the next pivot in R + 7
    always_ff @(posedge i_clk) begin
      if (stage7_valid && (stage7_idx == '0)) begin
        logic [MAX_STREAMS-1:0][NRM_W-1:0] norm;
        logic [MAX_STREAMS-1:0] done;
        logic [OUT_COLUMN_W-1:0] entry;
        column_t column;
        norm = '0;
        done = '1;
        out_side_r[SIDE_TONE_W-1:0] <= held_tone;
        for (int i = 0; i < OTHERS; i++) begin
          column = held_column[i+1];
          column.norm = norm_downdated_r[i];
          entry = OUT_COLUMN_W'(held_position[i+1]);
          entry[COLUMN_T_W-1:0] = column;
          entry[OUT_COLUMN_W-1-:RV_T_W] = rv[i];
          out_side_r[SIDE_TONE_W+i*OUT_COLUMN_W+:OUT_COLUMN_W] <= entry;
          norm[i] = norm_downdated_r[i];
          done[i] = !first_keep_r[i];
        end
        out_pivot_r <= pick_pivot(norm, done);
      end
    end

    assign o_valid   = out_valid_r;
    assign o_row_idx = out_idx_r;
    assign o_row     = out_row_r;
    assign o_pivot   = out_pivot_r;
    assign o_side    = out_side_r;
  end else begin : g_last
    assign o_valid   = 1'b0;
    assign o_row_idx = '0;
    assign o_row     = '0;
    assign o_pivot   = '0;
    assign o_side    = '0;
  end

  // write the layer once the antenna rows of q are known
  always_ff @(posedge i_clk) begin
    if (stage3_valid && (stage3_idx < ROW_IDX_W'(NUM_ANT))) begin
      q_column_r[stage3_idx[1:0]].re <= Q_W'(sat_q14(g_r[0]));
      q_column_r[stage3_idx[1:0]].im <= Q_W'(sat_q14(g_r[1]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) layer_valid_r <= 1'b0;
    else layer_valid_r <= stage4_valid && (stage4_idx == ROW_IDX_W'(NUM_ANT - 1));
  end

  always_ff @(posedge i_clk) begin
    if (stage4_valid && (stage4_idx == ROW_IDX_W'(NUM_ANT - 1))) begin
      layer_meta_r <= held_tone.meta;
      layer_r      <= '0;
      if (layer_active) begin
        layer_r.q      <= q_column_r;
        layer_r.r_diag <= r_diag;
        layer_r.r_gain <= r_gain;
        layer_r.snr    <= snr;
        layer_r.order  <= held_column[0].stream;
        for (int l = 0; l < STEP; l++) begin
          layer_r.r_col[l] <= sat_r(rv_t'(held_position[0][COLUMN_T_W+l*RV_T_W+:RV_T_W]));
        end
      end else begin
        layer_r.order <= STREAM_W'(STEP);
      end
    end
  end

  assign o_layer_valid = layer_valid_r;
  assign o_layer_meta  = layer_meta_r;
  assign o_layer       = layer_r;

  // saturate g once rounded
  function automatic logic signed [G_W-1:0] sat_g(logic signed [G_BIASED_W-1:0] rounded);
    if (rounded > G_BIASED_W'((1 <<< (G_W - 1)) - 1)) return G_W'((1 <<< (G_W - 1)) - 1);
    if (rounded < -G_BIASED_W'(1 <<< (G_W - 1))) return G_W'(-(1 <<< (G_W - 1)));
    return G_W'(rounded);
  endfunction

  function automatic logic signed [Q_W-1:0] sat_q14(logic signed [G_W-1:0] x);
    logic signed [G_W-2:0] rounded;
    rounded = (G_W - 1)'(((G_W + 1)'(x) + (G_W + 1)'(2)) >>> 2);
    if (rounded > (G_W - 1)'((1 <<< (Q_W - 1)) - 1)) return Q_W'((1 <<< (Q_W - 1)) - 1);
    if (rounded < -(G_W - 1)'(1 <<< (Q_W - 1))) return Q_W'(-(1 <<< (Q_W - 1)));
    return Q_W'(rounded);
  endfunction

  // round an rv entry to H-word units and saturate
  function automatic r_t sat_r(rv_t x);
    r_t result;
    result.re = sat_r_part(x.re);
    result.im = sat_r_part(x.im);
    return result;
  endfunction

  function automatic logic signed [R_W-1:0] sat_r_part(logic signed [RV_W-1:0] x);
    logic signed [RV_W-2:0] rounded;
    rounded = (RV_W - 1)'(((RV_W + 1)'(x) + (RV_W + 1)'(2)) >>> 2);
    if (rounded > (RV_W - 1)'((1 <<< (R_W - 1)) - 1)) return R_W'((1 <<< (R_W - 1)) - 1);
    if (rounded < -(RV_W - 1)'(1 <<< (R_W - 1))) return R_W'(-(1 <<< (R_W - 1)));
    return R_W'(rounded);
  endfunction

  function automatic logic signed [V_W-1:0] sat_v(logic signed [V_W+1:0] x);
    if (x > (V_W + 2)'((1 <<< (V_W - 1)) - 1)) return V_W'((1 <<< (V_W - 1)) - 1);
    if (x < -(V_W + 2)'(1 <<< (V_W - 1))) return V_W'(-(1 <<< (V_W - 1)));
    return V_W'(x);
  endfunction

`ifndef SYNTHESIS
  // the answer of the shared unit meets the first row of its tone
  a_answer_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage0_valid && (stage0_idx == '0)) |-> i_rs_valid);

  // the pivot of a step with live columns is a live column
  a_pivot_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (row_valid_r && (row_idx_r == '0) && row_active) |-> !in_column[0].done);
`endif

endmodule
