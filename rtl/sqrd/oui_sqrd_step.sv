// Column step of the sorted QR

module oui_sqrd_step
  import oui_pkg::*;
  import oui_sqrd_pkg::*;
#(
    parameter int STEP = 0
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // pass constants
    input  logic   [    NRM_W-1:0] i_floor_v,
    input  logic   [   RS_Y_W-1:0] i_inv_m,
    // rows in
    input  logic                   i_valid,
    input  logic   [ROW_IDX_W-1:0] i_row_idx,
    input  row_t                   i_row,
    input  side_t                  i_side,
    // shared reciprocal square root
    output logic                   o_rs_valid,
    output logic   [   RS_X_W-1:0] o_rs_x,
    input  logic                   i_rs_valid,
    input  logic   [   RS_M_W-1:0] i_rs_m,
    input  logic   [   RS_J_W-1:0] i_rs_j,
    input  logic   [   RS_Y_W-1:0] i_rs_y,
    // rows out
    output logic                   o_valid,
    output logic   [ROW_IDX_W-1:0] o_row_idx,
    output row_t                   o_row,
    output side_t                  o_side,
    // layer of the QR store
    output logic                   o_layer_valid,
    output meta_t                  o_layer_meta,
    output layer_t                 o_layer
);

  localparam int STREAMS = MAX_STREAMS;
  localparam int SLOT_IDX_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;
  localparam int CMUL_PRODUCT_W = V_W + V_W + 1;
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
  localparam int ROW_W = $bits(row_t);
  localparam int SIDE_W = $bits(side_t);
  localparam int INDEXED_ROW_W = ROW_IDX_W + ROW_W;

  // Register and accumulate the input. Row r of a tone enters in cycle r and leaves in cycle
  // r + 38. The last row is accumulated into P in cycle 12, and the shared unit is asked in
  // cycle 13 and answers in cycle R = 30.
  logic                                         row_valid_r;
  logic        [     ROW_IDX_W-1:0]             row_idx_r;
  row_t                                         row_r;
  logic        [        SLOT_W-1:0]             row_pivot_r;
  logic        [        SLOT_W-1:0]             pivot_hold_r;
  logic        [        SLOT_W-1:0]             row_pivot;
  logic        [       STREAMS-1:0]             done_hold_r;
  logic                                         active_hold_r;
  logic        [       STREAMS-1:0]             row_done;
  logic                                         row_active;
  side_t                                        side_in_r;
  logic                                         product_valid;
  logic        [     ROW_IDX_W-1:0]             product_idx;
  logic        [        SLOT_W-1:0]             product_pivot;
  logic        [       STREAMS-1:0]             product_done;
  logic                                         product_active;
  logic signed [CMUL_PRODUCT_W-1:0]             product_re       [STREAMS];
  logic signed [CMUL_PRODUCT_W-1:0]             product_im       [STREAMS];
  logic        [        SLOT_W-1:0]             tone_pivot_r;
  logic        [       STREAMS-1:0]             tone_done_r;
  logic                                         tone_active_r;
  p_word_t                                      p_sum_r;
  logic                                         p_done_r;

  // per-tone terms
  logic        [        SLOT_W-1:0]             answer_pivot;
  logic        [       STREAMS-1:0]             answer_done;
  logic        [        SLOT_W-1:0]             order;
  logic                                         layer_active;
  rv_row_t                                      rv;
  logic        [           R_W-1:0]             r_diag;
  logic        [           R_W-1:0]             r_gain;
  logic        [         SNR_W-1:0]             snr;
  logic        [       STREAMS-1:0][SQUARE_W:0] rv_square;

  // buffers
  logic        [ BUFFER_ADDR_W-1:0]             row_count_r;
  logic        [   SIDE_ADDR_W-1:0]             side_count_r;
  logic        [         ROW_W-1:0]             row_data;
  logic        [        SIDE_W-1:0]             side_data;
  side_t                                        side_r;

  // rows through the update, stage k in cycle R + k for row 0
  logic                                         stage0_valid;
  logic        [     ROW_IDX_W-1:0]             stage0_idx;
  row_t                                         stage0_row_r;
  logic        [        RS_Y_W-1:0]             stage0_y;
  logic        [        RS_J_W-1:0]             stage0_j;
  logic        [    SLOT_IDX_W-1:0]             stage0_pivot;
  logic signed [    G_BIASED_W-1:0]             g_low_r          [      2];
  logic signed [    G_BIASED_W-1:0]             g_high_r         [      2];
  logic signed [    G_BIASED_W-1:0]             g_biased_r       [      2];
  logic        [        RS_J_W-1:0]             g_j_r            [      2];
  logic                                         stage3_valid;
  logic        [     ROW_IDX_W-1:0]             stage3_idx;
  row_t                                         stage3_row;
  logic signed [           G_W-1:0]             g_r              [      2];
  logic                                         stage4_valid;
  logic        [     ROW_IDX_W-1:0]             stage4_idx;
  row_t                                         stage4_row;
  logic                                         stage6_valid;
  logic        [     ROW_IDX_W-1:0]             stage6_idx;
  row_t                                         stage6_row;
  logic                                         stage7_valid;
  logic        [     ROW_IDX_W-1:0]             stage7_idx;
  row_t                                         stage7_row;
  logic signed [      UPDATE_W-1:0]             update_re        [STREAMS];
  logic signed [      UPDATE_W-1:0]             update_im        [STREAMS];
  logic signed [     UPDATE_W-16:0]             term_r           [STREAMS] [2];
  logic        [        SLOT_W-1:0]             first_pivot_r;
  logic        [       STREAMS-1:0]             first_keep_r;
  logic        [        RS_Y_W-1:0]             first_y_r;
  logic        [        RS_J_W-1:0]             first_j_r;
  rv_row_t                                      first_rv_r;
  logic        [       STREAMS-1:0]             keep_held_r;
  logic        [       STREAMS-1:0]             keep;
  logic        [       STREAMS-1:0]             done_next;
  logic        [       STREAMS-1:0][ NRM_W-1:0] norm_downdated_r;
  logic                                         side_first;
  logic                                         out_valid_r;
  logic        [     ROW_IDX_W-1:0]             out_idx_r;
  row_t                                         out_row_r;
  side_t                                        out_side_r;

  // layer
  q_t          [       NUM_ANT-1:0]             q_column_r;
  logic                                         layer_valid_r;
  layer_t                                       layer_r;
  meta_t                                        layer_meta_r;

  // take the pivot with the first row of the tone
  assign row_pivot  = (row_idx_r == '0) ? row_pivot_r : pivot_hold_r;
  assign row_done   = (row_idx_r == '0) ? side_in_r.done : done_hold_r;
  assign row_active = (row_idx_r == '0) ? (int'(side_in_r.nss_m1) >= STEP) : active_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
      row_idx_r   <= '0;
    end else begin
      row_valid_r <= i_valid;
      row_idx_r   <= i_row_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    row_r <= i_row;
    row_pivot_r <= i_side.pivot;
    if (row_valid_r && (row_idx_r == '0)) begin
      pivot_hold_r  <= row_pivot;
      done_hold_r   <= row_done;
      active_hold_r <= row_active;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && (i_row_idx == '0)) side_in_r <= i_side;
  end

  // accumulate conj(a_p) a_s over the rows
  for (genvar s = 0; s < STREAMS; s++) begin : g_acc
    oui_sqrd_cmul #(
        .A_W (V_W),
        .B_W (V_W),
        .CONJ(1'b1)
    ) u_cmul (
        .i_clk (i_clk),
        .i_a_re(row_r[s].re),
        .i_a_im(row_r[s].im),
        .i_b_re(row_r[SLOT_IDX_W'(row_pivot)].re),
        .i_b_im(row_r[SLOT_IDX_W'(row_pivot)].im),
        .o_p_re(product_re[s]),
        .o_p_im(product_im[s])
    );
  end

  oui_delay #(
      .WIDTH(ROW_IDX_W + SLOT_W + STREAMS + 1),
      .DEPTH(CMUL_LAT)
  ) u_product_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(row_valid_r),
      .i_data ({row_idx_r, row_pivot, row_done, row_active}),
      .o_valid(product_valid),
      .o_data ({product_idx, product_pivot, product_done, product_active})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p_done_r <= 1'b0;
    else p_done_r <= product_valid && (product_idx == ROW_IDX_W'(ROWS - 1));
  end

  always_ff @(posedge i_clk) begin
    if (product_valid && (product_idx == ROW_IDX_W'(ROWS - 1))) begin
      tone_pivot_r  <= product_pivot;
      tone_done_r   <= product_done;
      tone_active_r <= product_active;
    end
    if (product_valid) begin
      for (int s = 0; s < STREAMS; s++) begin
        p_sum_r[s][0] <= ((product_idx == '0) ? '0 : p_sum_r[s][0])
                         + {{(P_W - CMUL_PRODUCT_W){product_re[s][CMUL_PRODUCT_W-1]}}, product_re[s]};
        p_sum_r[s][1] <= ((product_idx == '0) ? '0 : p_sum_r[s][1])
                         + {{(P_W - CMUL_PRODUCT_W){product_im[s][CMUL_PRODUCT_W-1]}}, product_im[s]};
      end
    end
  end

  // form the per-tone terms with the shared unit
  oui_sqrd_coef u_coef (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_floor_v     (i_floor_v),
      .i_inv_m       (i_inv_m),
      .i_valid       (p_done_r),
      .i_p           (p_sum_r),
      .i_pivot       (tone_pivot_r),
      .i_done        (tone_done_r),
      .i_active      (tone_active_r),
      .o_rs_valid    (o_rs_valid),
      .o_rs_x        (o_rs_x),
      .i_rs_valid    (i_rs_valid),
      .i_rs_m        (i_rs_m),
      .i_rs_j        (i_rs_j),
      .i_rs_y        (i_rs_y),
      .o_pivot       (answer_pivot),
      .o_done        (answer_done),
      .o_order       (order),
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
    stage0_row_r <= row_t'(row_data);
    side_r <= side_t'(side_data);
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
  always_comb begin
    done_next = answer_done;
    done_next[SLOT_IDX_W'(answer_pivot)] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (stage0_valid && (stage0_idx == '0)) begin
      first_pivot_r <= answer_pivot;
      first_keep_r  <= ~done_next;
      first_y_r     <= i_rs_y;
      first_j_r     <= i_rs_j;
    end
    if (stage3_valid && (stage3_idx == '0)) first_rv_r <= rv;
  end

  // Form g = sat(rs(2 a[r][p] y, j), 18) in R + 1 to R + 3. The partial products of a[r][p]
  // and the low and high part of 2 y come first, the rounding bias riding on the low one, then
  // their shifted sum, then the shift and the clamp.
  assign stage0_pivot = SLOT_IDX_W'((stage0_idx == '0) ? answer_pivot : first_pivot_r);
  assign stage0_y = (stage0_idx == '0) ? i_rs_y : first_y_r;
  assign stage0_j = (stage0_idx == '0) ? i_rs_j : first_j_r;

  always_ff @(posedge i_clk) begin
    logic signed [V_W-1:0] a[2];
    logic [RS_Y_W:0] y2;
    a[0] = stage0_row_r[stage0_pivot].re;
    a[1] = stage0_row_r[stage0_pivot].im;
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
      .WIDTH(INDEXED_ROW_W),
      .DEPTH(3)
  ) u_stage3_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage0_valid),
      .i_data ({stage0_idx, stage0_row_r}),
      .o_valid(stage3_valid),
      .o_data ({stage3_idx, stage3_row})
  );

  // form r q for every remaining slot in R + 4 to R + 6
  for (genvar s = 0; s < STREAMS; s++) begin : g_update
    oui_sqrd_cmul #(
        .A_W (RV_W),
        .B_W (G_W),
        .CONJ(1'b0)
    ) u_cmul (
        .i_clk (i_clk),
        .i_a_re((stage3_idx == '0) ? rv[s].re : first_rv_r[s].re),
        .i_a_im((stage3_idx == '0) ? rv[s].im : first_rv_r[s].im),
        .i_b_re(g_r[0]),
        .i_b_im(g_r[1]),
        .o_p_re(update_re[s]),
        .o_p_im(update_im[s])
    );
  end

  oui_delay #(
      .WIDTH(INDEXED_ROW_W),
      .DEPTH(1)
  ) u_stage4_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage3_valid),
      .i_data ({stage3_idx, stage3_row}),
      .o_valid(stage4_valid),
      .o_data ({stage4_idx, stage4_row})
  );

  oui_delay #(
      .WIDTH(INDEXED_ROW_W),
      .DEPTH(CMUL_LAT - 1)
  ) u_stage6_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage4_valid),
      .i_data ({stage4_idx, stage4_row}),
      .o_valid(stage6_valid),
      .o_data ({stage6_idx, stage6_row})
  );

  oui_delay #(
      .WIDTH(INDEXED_ROW_W),
      .DEPTH(1)
  ) u_stage7_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage6_valid),
      .i_data ({stage6_idx, stage6_row}),
      .o_valid(stage7_valid),
      .o_data ({stage7_idx, stage7_row})
  );

  // round the products in R + 7
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      term_r[s][0] <= (UPDATE_W - 15)'((update_re[s] + UPDATE_W'(1 << 15)) >>> 16);
      term_r[s][1] <= (UPDATE_W - 15)'((update_im[s] + UPDATE_W'(1 << 15)) >>> 16);
    end
  end

  // subtract them from the rows in R + 8
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= stage7_valid;
  end

  always_ff @(posedge i_clk) begin
    out_idx_r <= stage7_idx;
    for (int s = 0; s < STREAMS; s++) begin
      if (keep[s]) begin
        out_row_r[s].re <= sat_v((V_W + 2)'(stage7_row[s].re) - (V_W + 2)'(term_r[s][0]));
        out_row_r[s].im <= sat_v((V_W + 2)'(stage7_row[s].im) - (V_W + 2)'(term_r[s][1]));
      end else begin
        out_row_r[s] <= '0;
      end
    end
  end

  assign keep = (stage7_idx == '0) ? first_keep_r : keep_held_r;

  always_ff @(posedge i_clk) begin
    if (stage7_valid && (stage7_idx == '0)) keep_held_r <= first_keep_r;
  end

  // downdate the norms that travelled with the tone in R + 6
  assign side_first = stage6_valid && (stage6_idx == '0);

  always_ff @(posedge i_clk) begin
    if (side_first) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (NRM_W'(rv_square[s]) >= side_r.norm[s]) norm_downdated_r[s] <= '0;
        else norm_downdated_r[s] <= side_r.norm[s] - NRM_W'(rv_square[s]);
      end
    end
  end

  // pass the state on, picking the next pivot at R + 7
  always_ff @(posedge i_clk) begin
    if (side_first) begin
      out_side_r            <= side_r;
      out_side_r.rrow[STEP] <= rv;
    end
    if (stage7_valid && (stage7_idx == '0)) begin
      out_side_r.norm  <= norm_downdated_r;
      out_side_r.done  <= first_keep_r ^ {STREAMS{1'b1}};
      out_side_r.pivot <= pick_pivot(norm_downdated_r, first_keep_r ^ {STREAMS{1'b1}});
    end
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
      layer_meta_r <= out_side_r.meta;
      layer_r      <= '0;
      if (layer_active) begin
        layer_r.q      <= q_column_r;
        layer_r.r_diag <= r_diag;
        layer_r.r_gain <= r_gain;
        layer_r.snr    <= snr;
        layer_r.order  <= order;
        for (int l = 0; l < STEP; l++) begin
          layer_r.r_col[l].re <= sat_r(out_side_r.rrow[l][SLOT_IDX_W'(order)].re);
          layer_r.r_col[l].im <= sat_r(out_side_r.rrow[l][SLOT_IDX_W'(order)].im);
        end
      end else begin
        layer_r.order <= STREAM_W'(STEP);
      end
    end
  end

  assign o_valid       = out_valid_r;
  assign o_row_idx     = out_idx_r;
  assign o_row         = out_row_r;
  assign o_side        = out_side_r;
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

  function automatic logic signed [R_W-1:0] sat_r(logic signed [RV_W-1:0] x);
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
`endif

endmodule
