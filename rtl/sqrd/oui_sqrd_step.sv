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

  localparam int MS = MAX_STREAMS;
  localparam int SLOT_IDX_W = (MS > 1) ? $clog2(MS) : 1;
  localparam int CM_W = V_W + V_W + 1;
  localparam int BUF_DEPTH = 32;
  localparam int BUF_AW = 5;
  localparam int BUF_DELAY = 27;
  localparam int SIDE_DEPTH = 64;
  localparam int SIDE_AW = 6;
  localparam int SIDE_DELAY = 33;
  localparam int CMUL_LAT = 3;
  localparam int TAP_R = 29;
  localparam int GB_W = V_W + RS_Y_W + 3;
  localparam int G_LO_W = 8;
  localparam int UPD_W = RV_W + G_W + 1;
  localparam int SQ_W = 2 * RV_W;
  localparam int ROW_W = $bits(row_t);
  localparam int SIDE_W = $bits(side_t);
  localparam int IR_W = ROW_IDX_W + ROW_W;

  // Register and accumulate the input. Row r of a tone enters in cycle r and leaves in cycle
  // r + 38. The last row is accumulated into P in cycle 12, and the shared unit is asked in
  // cycle 13 and answers in cycle R = 30.
  logic                                    a_valid_r;
  logic        [ ROW_IDX_W-1:0]            a_idx_r;
  row_t                                    a_row_r;
  logic        [    SLOT_W-1:0]            a_pivot_r;
  logic        [    SLOT_W-1:0]            pivot_hold_r;
  logic        [    SLOT_W-1:0]            a_pivot;
  logic        [        MS-1:0]            done_hold_r;
  logic                                    active_hold_r;
  logic        [        MS-1:0]            a_done;
  logic                                    a_active;
  side_t                                   side_in_r;
  logic                                    cm_valid;
  logic        [ ROW_IDX_W-1:0]            cm_idx;
  logic        [    SLOT_W-1:0]            cm_pivot;
  logic        [        MS-1:0]            cm_done;
  logic                                    cm_active;
  logic signed [      CM_W-1:0]            cm_re         [MS];
  logic signed [      CM_W-1:0]            cm_im         [MS];
  logic        [    SLOT_W-1:0]            tone_pivot_r;
  logic        [        MS-1:0]            tone_done_r;
  logic                                    tone_active_r;
  p_word_t                                 acc_r;
  logic                                    acc_done_r;

  // per-tone terms
  logic        [    SLOT_W-1:0]            r_pivot;
  logic        [        MS-1:0]            r_done;
  logic        [    SLOT_W-1:0]            order;
  logic                                    layer_active;
  rv_row_t                                 rv;
  logic        [       R_W-1:0]            r_diag;
  logic        [       R_W-1:0]            r_gain;
  logic        [     SNR_W-1:0]            snr;
  logic        [        MS-1:0][   SQ_W:0] rsq;

  // buffers
  logic        [    BUF_AW-1:0]            cnt_r;
  logic        [   SIDE_AW-1:0]            side_cnt_r;
  logic        [     ROW_W-1:0]            buf_data;
  logic        [    SIDE_W-1:0]            side_data;
  side_t                                   side_r;

  // rows through the update, stage k in cycle R + k for row 0
  logic                                    s0_valid;
  logic        [ ROW_IDX_W-1:0]            s0_idx;
  row_t                                    s0_row_r;
  logic        [    RS_Y_W-1:0]            s0_y;
  logic        [    RS_J_W-1:0]            s0_j;
  logic        [SLOT_IDX_W-1:0]            s0_p;
  logic signed [      GB_W-1:0]            gl_r          [ 2];
  logic signed [      GB_W-1:0]            gh_r          [ 2];
  logic signed [      GB_W-1:0]            gb_r          [ 2];
  logic        [    RS_J_W-1:0]            gj_r          [ 2];
  logic                                    s3_valid;
  logic        [ ROW_IDX_W-1:0]            s3_idx;
  row_t                                    s3_row;
  logic signed [       G_W-1:0]            g_r           [ 2];
  logic                                    s4_valid;
  logic        [ ROW_IDX_W-1:0]            s4_idx;
  row_t                                    s4_row;
  logic                                    s6_valid;
  logic        [ ROW_IDX_W-1:0]            s6_idx;
  row_t                                    s6_row;
  logic                                    s7_valid;
  logic        [ ROW_IDX_W-1:0]            s7_idx;
  row_t                                    s7_row;
  logic signed [     UPD_W-1:0]            upd_re        [MS];
  logic signed [     UPD_W-1:0]            upd_im        [MS];
  logic signed [    UPD_W-16:0]            t_r           [MS] [2];
  logic        [    SLOT_W-1:0]            c_pivot_r;
  logic        [        MS-1:0]            c_keep_r;
  logic        [    RS_Y_W-1:0]            c_y_r;
  logic        [    RS_J_W-1:0]            c_j_r;
  rv_row_t                                 c_rv_r;
  logic        [        MS-1:0]            keep_out_r;
  logic        [        MS-1:0]            keep;
  logic        [        MS-1:0]            done_next;
  logic        [        MS-1:0][NRM_W-1:0] norm_dd_r;
  logic                                    side_first;
  logic                                    out_valid_r;
  logic        [ ROW_IDX_W-1:0]            out_idx_r;
  row_t                                    out_row_r;
  side_t                                   out_side_r;

  // layer
  q_t          [   NUM_ANT-1:0]            q_col_r;
  logic                                    layer_valid_r;
  layer_t                                  layer_r;
  meta_t                                   layer_meta_r;

  // take the pivot with the first row of the tone
  assign a_pivot  = (a_idx_r == '0) ? a_pivot_r : pivot_hold_r;
  assign a_done   = (a_idx_r == '0) ? side_in_r.done : done_hold_r;
  assign a_active = (a_idx_r == '0) ? (int'(side_in_r.nss_m1) >= STEP) : active_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      a_idx_r   <= '0;
    end else begin
      a_valid_r <= i_valid;
      a_idx_r   <= i_row_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    a_row_r   <= i_row;
    a_pivot_r <= i_side.pivot;
    if (a_valid_r && (a_idx_r == '0)) begin
      pivot_hold_r  <= a_pivot;
      done_hold_r   <= a_done;
      active_hold_r <= a_active;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && (i_row_idx == '0)) side_in_r <= i_side;
  end

  // accumulate conj(a_p) a_s over the rows
  for (genvar s = 0; s < MS; s++) begin : g_acc
    oui_sqrd_cmul #(
        .A_W (V_W),
        .B_W (V_W),
        .CONJ(1'b1)
    ) u_cmul (
        .i_clk (i_clk),
        .i_a_re(a_row_r[s].re),
        .i_a_im(a_row_r[s].im),
        .i_b_re(a_row_r[SLOT_IDX_W'(a_pivot)].re),
        .i_b_im(a_row_r[SLOT_IDX_W'(a_pivot)].im),
        .o_p_re(cm_re[s]),
        .o_p_im(cm_im[s])
    );
  end

  oui_delay #(
      .WIDTH(ROW_IDX_W + SLOT_W + MS + 1),
      .DEPTH(CMUL_LAT)
  ) u_cm_dly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(a_valid_r),
      .i_data ({a_idx_r, a_pivot, a_done, a_active}),
      .o_valid(cm_valid),
      .o_data ({cm_idx, cm_pivot, cm_done, cm_active})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) acc_done_r <= 1'b0;
    else acc_done_r <= cm_valid && (cm_idx == ROW_IDX_W'(ROWS - 1));
  end

  always_ff @(posedge i_clk) begin
    if (cm_valid && (cm_idx == ROW_IDX_W'(ROWS - 1))) begin
      tone_pivot_r  <= cm_pivot;
      tone_done_r   <= cm_done;
      tone_active_r <= cm_active;
    end
    if (cm_valid) begin
      for (int s = 0; s < MS; s++) begin
        acc_r[s][0] <= ((cm_idx == '0) ? '0 : acc_r[s][0]) + {{(P_W - CM_W){cm_re[s][CM_W-1]}}, cm_re[s]};
        acc_r[s][1] <= ((cm_idx == '0) ? '0 : acc_r[s][1]) + {{(P_W - CM_W){cm_im[s][CM_W-1]}}, cm_im[s]};
      end
    end
  end

  // the shared unit, the entries of R and the terms of the layer
  oui_sqrd_coef u_coef (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_floor_v     (i_floor_v),
      .i_inv_m       (i_inv_m),
      .i_valid       (acc_done_r),
      .i_p           (acc_r),
      .i_pivot       (tone_pivot_r),
      .i_done        (tone_done_r),
      .i_active      (tone_active_r),
      .o_rs_valid    (o_rs_valid),
      .o_rs_x        (o_rs_x),
      .i_rs_valid    (i_rs_valid),
      .i_rs_m        (i_rs_m),
      .i_rs_j        (i_rs_j),
      .i_rs_y        (i_rs_y),
      .o_pivot       (r_pivot),
      .o_done        (r_done),
      .o_order       (order),
      .o_layer_active(layer_active),
      .o_rv          (rv),
      .o_r_diag      (r_diag),
      .o_r_gain      (r_gain),
      .o_snr         (snr),
      .o_rsq         (rsq)
  );

  // delay the rows in RAM until their update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r      <= '0;
      side_cnt_r <= '0;
    end else begin
      cnt_r      <= cnt_r + 1'b1;
      side_cnt_r <= side_cnt_r + 1'b1;
    end
  end

  oui_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(ROW_W)
  ) u_rows (
      .i_clk    (i_clk),
      .i_wr_en  (a_valid_r && i_rst_n),
      .i_wr_addr(cnt_r),
      .i_wr_data(a_row_r),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(cnt_r - BUF_AW'(BUF_DELAY)),
      .o_rd_data(buf_data)
  );

  oui_ram_1r1w #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(SIDE_W)
  ) u_side (
      .i_clk    (i_clk),
      .i_wr_en  (a_valid_r && (a_idx_r == '0) && i_rst_n),
      .i_wr_addr(side_cnt_r),
      .i_wr_data(side_in_r),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(side_cnt_r - SIDE_AW'(SIDE_DELAY)),
      .o_rd_data(side_data)
  );

  always_ff @(posedge i_clk) begin
    s0_row_r <= row_t'(buf_data);
    side_r   <= side_t'(side_data);
  end

  // carry row valid and index to the shared unit answer
  oui_delay #(
      .WIDTH(ROW_IDX_W),
      .DEPTH(TAP_R)
  ) u_r_dly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(a_valid_r),
      .i_data (a_idx_r),
      .o_valid(s0_valid),
      .o_data (s0_idx)
  );

  // latch the update parameters with the first row
  always_comb begin
    done_next = r_done;
    done_next[SLOT_IDX_W'(r_pivot)] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid && (s0_idx == '0)) begin
      c_pivot_r <= r_pivot;
      c_keep_r  <= ~done_next;
      c_y_r     <= i_rs_y;
      c_j_r     <= i_rs_j;
    end
    if (s3_valid && (s3_idx == '0)) c_rv_r <= rv;
  end

  // R + 1 to R + 3: g = sat(rs(2 a[r][p] y, j), 18). The partial products of a[r][p] and the
  // low and high part of 2 y come first, the rounding bias riding on the low one, then their
  // shifted sum, then the shift and the clamp.
  assign s0_p = SLOT_IDX_W'((s0_idx == '0) ? r_pivot : c_pivot_r);
  assign s0_y = (s0_idx == '0) ? i_rs_y : c_y_r;
  assign s0_j = (s0_idx == '0) ? i_rs_j : c_j_r;

  always_ff @(posedge i_clk) begin
    logic signed [V_W-1:0] a[2];
    logic [RS_Y_W:0] y2;
    a[0] = s0_row_r[s0_p].re;
    a[1] = s0_row_r[s0_p].im;
    y2   = {s0_y, 1'b0};
    for (int c = 0; c < 2; c++) begin
      gl_r[c] <= GB_W'(a[c]) * $signed(
          GB_W'(y2[G_LO_W-1:0])
      ) + ((s0_j == '0) ? '0 : (GB_W'(1) <<< (s0_j - 1'b1)));
      gh_r[c] <= GB_W'(a[c]) * $signed(GB_W'(y2[RS_Y_W:G_LO_W]));
    end
    gj_r[0] <= s0_j;
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) gb_r[c] <= (gh_r[c] <<< G_LO_W) + gl_r[c];
    gj_r[1] <= gj_r[0];
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) g_r[c] <= sat_g(gb_r[c] >>> gj_r[1]);
  end

  oui_delay #(
      .WIDTH(IR_W),
      .DEPTH(3)
  ) u_s3_dly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s0_valid),
      .i_data ({s0_idx, s0_row_r}),
      .o_valid(s3_valid),
      .o_data ({s3_idx, s3_row})
  );

  // R + 4 to R + 6: subtract r q from every remaining slot
  for (genvar s = 0; s < MS; s++) begin : g_upd
    oui_sqrd_cmul #(
        .A_W (RV_W),
        .B_W (G_W),
        .CONJ(1'b0)
    ) u_cmul (
        .i_clk (i_clk),
        .i_a_re((s3_idx == '0) ? rv[s].re : c_rv_r[s].re),
        .i_a_im((s3_idx == '0) ? rv[s].im : c_rv_r[s].im),
        .i_b_re(g_r[0]),
        .i_b_im(g_r[1]),
        .o_p_re(upd_re[s]),
        .o_p_im(upd_im[s])
    );
  end

  oui_delay #(
      .WIDTH(IR_W),
      .DEPTH(1)
  ) u_s4_dly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s3_valid),
      .i_data ({s3_idx, s3_row}),
      .o_valid(s4_valid),
      .o_data ({s4_idx, s4_row})
  );

  oui_delay #(
      .WIDTH(IR_W),
      .DEPTH(CMUL_LAT - 1)
  ) u_s6_dly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s4_valid),
      .i_data ({s4_idx, s4_row}),
      .o_valid(s6_valid),
      .o_data ({s6_idx, s6_row})
  );

  oui_delay #(
      .WIDTH(IR_W),
      .DEPTH(1)
  ) u_s7_dly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s6_valid),
      .i_data ({s6_idx, s6_row}),
      .o_valid(s7_valid),
      .o_data ({s7_idx, s7_row})
  );

  // R + 7: round the products
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MS; s++) begin
      t_r[s][0] <= (UPD_W - 15)'((upd_re[s] + UPD_W'(1 << 15)) >>> 16);
      t_r[s][1] <= (UPD_W - 15)'((upd_im[s] + UPD_W'(1 << 15)) >>> 16);
    end
  end

  // R + 8: subtract
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= s7_valid;
  end

  always_ff @(posedge i_clk) begin
    out_idx_r <= s7_idx;
    for (int s = 0; s < MS; s++) begin
      if (keep[s]) begin
        out_row_r[s].re <= sat_v((V_W + 2)'(s7_row[s].re) - (V_W + 2)'(t_r[s][0]));
        out_row_r[s].im <= sat_v((V_W + 2)'(s7_row[s].im) - (V_W + 2)'(t_r[s][1]));
      end else begin
        out_row_r[s] <= '0;
      end
    end
  end

  assign keep = (s7_idx == '0) ? c_keep_r : keep_out_r;

  always_ff @(posedge i_clk) begin
    if (s7_valid && (s7_idx == '0)) keep_out_r <= c_keep_r;
  end

  // R + 6: downdate with the norms that travelled with the tone
  assign side_first = s6_valid && (s6_idx == '0);

  always_ff @(posedge i_clk) begin
    if (side_first) begin
      for (int s = 0; s < MS; s++) begin
        if (NRM_W'(rsq[s]) >= side_r.norm[s]) norm_dd_r[s] <= '0;
        else norm_dd_r[s] <= side_r.norm[s] - NRM_W'(rsq[s]);
      end
    end
  end

  // pass the state on, picking the next pivot at R + 7
  always_ff @(posedge i_clk) begin
    if (side_first) begin
      out_side_r            <= side_r;
      out_side_r.rrow[STEP] <= rv;
    end
    if (s7_valid && (s7_idx == '0)) begin
      out_side_r.norm  <= norm_dd_r;
      out_side_r.done  <= c_keep_r ^ {MS{1'b1}};
      out_side_r.pivot <= pick_pivot(norm_dd_r, c_keep_r ^ {MS{1'b1}});
    end
  end

  // write the layer once the antenna rows of q are known
  always_ff @(posedge i_clk) begin
    if (s3_valid && (s3_idx < ROW_IDX_W'(NUM_ANT))) begin
      q_col_r[s3_idx[1:0]].re <= Q_W'(sat_q14(g_r[0]));
      q_col_r[s3_idx[1:0]].im <= Q_W'(sat_q14(g_r[1]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) layer_valid_r <= 1'b0;
    else layer_valid_r <= s4_valid && (s4_idx == ROW_IDX_W'(NUM_ANT - 1));
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid && (s4_idx == ROW_IDX_W'(NUM_ANT - 1))) begin
      layer_meta_r <= out_side_r.meta;
      layer_r      <= '0;
      if (layer_active) begin
        layer_r.q      <= q_col_r;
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

  // saturation of g once rounded
  function automatic logic signed [G_W-1:0] sat_g(logic signed [GB_W-1:0] rounded);
    if (rounded > GB_W'((1 <<< (G_W - 1)) - 1)) return G_W'((1 <<< (G_W - 1)) - 1);
    if (rounded < -GB_W'(1 <<< (G_W - 1))) return G_W'(-(1 <<< (G_W - 1)));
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
      (s0_valid && (s0_idx == '0)) |-> i_rs_valid);
`endif

endmodule
