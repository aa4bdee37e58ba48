// Column step of the sorted QR

module oui_sqrd_step
  import oui_pkg::*;
  import oui_sqrd_pkg::*;
#(
    parameter int STEP = 0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // pass constants
    input  logic      [    NRM_W-1:0] i_floor_v,
    input  logic      [   RS_Y_W-1:0] i_inv_m,
    // rows in
    input  logic                      i_valid,
    input  logic      [ROW_IDX_W-1:0] i_row_idx,
    input  row_t                      i_row,
    input  side_t                     i_side,
    // shared reciprocal square root
    output logic                      o_rs_valid,
    output logic      [   RS_X_W-1:0] o_rs_x,
    output step_pay_t                 o_rs_pay,
    input  logic                      i_rs_valid,
    input  step_pay_t                 i_rs_pay,
    input  logic      [   RS_M_W-1:0] i_rs_m,
    input  logic      [   RS_J_W-1:0] i_rs_j,
    input  logic      [   RS_Y_W-1:0] i_rs_y,
    // rows out
    output logic                      o_valid,
    output logic      [ROW_IDX_W-1:0] o_row_idx,
    output row_t                      o_row,
    output side_t                     o_side,
    // layer of the QR store
    output logic                      o_layer_valid,
    output meta_t                     o_layer_meta,
    output layer_t                    o_layer
);

  localparam int MS = MAX_STREAMS;
  localparam int SLOT_IDX_W = (MS > 1) ? $clog2(MS) : 1;
  localparam int CM_W = V_W + V_W + 1;
  localparam int BUF_DEPTH = 32;
  localparam int BUF_AW = 5;
  localparam int BUF_DELAY = 29;
  localparam int SIDE_DEPTH = 64;
  localparam int SIDE_AW = 6;
  localparam int SIDE_DELAY = 30;
  localparam int DLY = 33;
  localparam int TAP_C1 = 31;
  localparam int TAP_SIDE = 32;
  localparam int C_W = P_W;
  localparam int FJ_W = 24;
  localparam int CY_W = C_W + RS_Y_W;
  localparam int GP_W = V_W + RS_Y_W + 1;
  localparam int UPD_W = RV_W + G_W + 1;
  localparam int SQ_W = 2 * RV_W;
  localparam int MY_W = RS_M_W + RS_Y_W;
  localparam int SNRP_W = R_W + RS_Y_W;
  localparam int ROW_W = $bits(row_t);
  localparam int SIDE_W = $bits(side_t);

  typedef logic signed [P_W-1:0] p_t;
  typedef p_t [MS-1:0][1:0] p_word_t;

  // input register and accumulation
  logic                                         a_valid_r;
  logic        [  ROW_IDX_W-1:0]                a_idx_r;
  row_t                                         a_row_r;
  logic        [     SLOT_W-1:0]                a_pivot_r;
  logic        [     SLOT_W-1:0]                pivot_hold_r;
  logic        [     SLOT_W-1:0]                a_pivot;
  logic        [         MS-1:0]                done_hold_r;
  logic                                         active_hold_r;
  logic        [         MS-1:0]                a_done;
  logic                                         a_active;
  side_t                                        side_in_r;
  logic        [  ROW_IDX_W-1:0]                acc_idx_r      [1:2];
  logic        [     SLOT_W-1:0]                acc_pivot_r    [1:2];
  logic        [         MS-1:0]                acc_dmask_r    [1:2];
  logic                                         acc_active_r   [1:2];
  logic        [     SLOT_W-1:0]                tone_pivot_r;
  logic        [         MS-1:0]                tone_done_r;
  logic                                         tone_active_r;
  logic        [         MS-1:0]                cm_valid;
  logic signed [       CM_W-1:0]                cm_re          [ MS];
  logic signed [       CM_W-1:0]                cm_im          [ MS];
  p_word_t                                      acc_r;
  logic                                         acc_done_r;
  logic        [      NRM_W-1:0]                nf_r;
  logic                                         rs_req_r;
  step_pay_t                                    pay_r;

  // buffers
  logic        [     BUF_AW-1:0]                cnt_r;
  logic        [    SIDE_AW-1:0]                side_cnt_r;
  logic        [      ROW_W-1:0]                buf_data;
  logic        [     SIDE_W-1:0]                side_data;
  row_t                                         c0_row_r;
  side_t                                        side_r;
  logic        [        DLY-1:0]                dly_v_r;
  logic        [        DLY-1:0][ROW_IDX_W-1:0] dly_idx_r;
  logic                                         c_first;
  logic                                         side_first;
  logic        [         MS-1:0]                keep_out_r;
  logic        [         MS-1:0]                keep;

  // per-tone results
  logic        [     SLOT_W-1:0]                b_pivot_r      [1:3];
  logic        [         MS-1:0]                b_done_r       [1:3];
  logic                                         b_active_r     [1:3];
  logic        [     RS_Y_W-1:0]                b_y_r          [1:2];
  logic        [     RS_J_W-1:0]                b_j_r          [1:2];
  logic signed [        C_W-1:0]                c_r            [ MS] [2];
  logic        [       MY_W-1:0]                my_r;
  logic signed [       CY_W-1:0]                cy_r           [ MS] [2];
  logic        [        R_W-1:0]                r_diag_r;
  logic        [       FJ_W-1:0]                fj_r;
  logic        [FJ_W+RS_Y_W-1:0]                fy_r;
  logic        [       FJ_W-1:0]                s2r_r;
  logic        [        R_W-1:0]                gain_r;
  rv_row_t                                      rv_r;
  logic        [     SNRP_W-1:0]                snrp_r;
  logic        [      SNR_W-1:0]                snr_r;
  logic        [         MS-1:0][       SQ_W:0] rsq_r;
  logic        [         MS-1:0][    NRM_W-1:0] norm_dd_r;
  logic                                         dd_first_r;
  logic        [            1:0][   SLOT_W-1:0] half_r;
  logic        [            1:0]                half_done_r;
  logic        [         MS-1:0]                done_next;
  logic        [     SLOT_W-1:0]                next_pivot;
  logic        [         MY_W:0]                r_round;
  logic        [       SNRP_W:0]                snr_round;

  // row update
  logic        [     SLOT_W-1:0]                c_pivot_r;
  logic        [         MS-1:0]                c_keep_r;
  logic        [     RS_Y_W-1:0]                c_y_r;
  logic        [     RS_J_W-1:0]                c_j_r;
  rv_row_t                                      c_rv_r;
  logic                                         c1_valid_r;
  logic        [  ROW_IDX_W-1:0]                c1_idx_r;
  row_t                                         c1_row_r;
  logic signed [       GP_W-1:0]                gp_r           [  2];
  logic                                         c2_valid_r;
  logic        [  ROW_IDX_W-1:0]                c2_idx_r;
  row_t                                         c2_row_r;
  logic signed [        G_W-1:0]                g_r            [  2];
  row_t                                         c3_row_r;
  row_t                                         c4_row_r;
  logic        [  ROW_IDX_W-1:0]                c3_idx_r;
  logic        [  ROW_IDX_W-1:0]                c4_idx_r;
  logic        [         MS-1:0]                upd_valid;
  logic signed [      UPD_W-1:0]                upd_re         [ MS];
  logic signed [      UPD_W-1:0]                upd_im         [ MS];
  logic                                         c5_valid_r;
  logic        [  ROW_IDX_W-1:0]                c5_idx_r;
  row_t                                         c5_row_r;
  logic signed [     UPD_W-16:0]                t_r            [ MS] [2];
  logic                                         out_valid_r;
  logic        [  ROW_IDX_W-1:0]                out_idx_r;
  row_t                                         out_row_r;
  side_t                                        out_side_r;

  // layer
  q_t          [    NUM_ANT-1:0]                q_col_r;
  logic                                         layer_valid_r;
  logic                                         upd_valid_d1_r;
  layer_t                                       layer_r;
  meta_t                                        layer_meta_r;

  // pivot of the tone, taken with its first row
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
    oui_cmul #(
        .A_W(V_W),
        .B_W(V_W)
    ) u_cmul (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (a_valid_r),
        .i_a_re  (a_row_r[s].re),
        .i_a_im  (a_row_r[s].im),
        .i_b_re  (a_row_r[SLOT_IDX_W'(a_pivot)].re),
        .i_b_im  (a_row_r[SLOT_IDX_W'(a_pivot)].im),
        .i_conj_b(1'b1),
        .o_valid (cm_valid[s]),
        .o_p_re  (cm_re[s]),
        .o_p_im  (cm_im[s])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_done_r <= 1'b0;
    end else begin
      acc_done_r <= (&cm_valid) && (acc_idx_r[2] == ROW_IDX_W'(ROWS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    acc_idx_r[1]    <= a_idx_r;
    acc_idx_r[2]    <= acc_idx_r[1];
    acc_pivot_r[1]  <= a_pivot;
    acc_pivot_r[2]  <= acc_pivot_r[1];
    acc_dmask_r[1]  <= a_done;
    acc_dmask_r[2]  <= acc_dmask_r[1];
    acc_active_r[1] <= a_active;
    acc_active_r[2] <= acc_active_r[1];
    if ((&cm_valid) && (acc_idx_r[2] == ROW_IDX_W'(ROWS - 1))) begin
      tone_pivot_r  <= acc_pivot_r[2];
      tone_done_r   <= acc_dmask_r[2];
      tone_active_r <= acc_active_r[2];
    end
    if (&cm_valid) begin
      for (int s = 0; s < MS; s++) begin
        acc_r[s][0] <= ((acc_idx_r[2] == '0) ? '0 : acc_r[s][0]) + {{(P_W - CM_W){cm_re[s][CM_W-1]}}, cm_re[s]};
        acc_r[s][1] <= ((acc_idx_r[2] == '0) ? '0 : acc_r[s][1]) + {{(P_W - CM_W){cm_im[s][CM_W-1]}}, cm_im[s]};
      end
    end
  end

  // clamp the fresh pivot norm and send it with P to the shared unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_req_r <= 1'b0;
    end else begin
      rs_req_r <= acc_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_done_r) begin
      logic [NRM_W-1:0] fresh;
      fresh = NRM_W'(acc_r[SLOT_IDX_W'(tone_pivot_r)][0]);
      if (fresh < i_floor_v) fresh = i_floor_v;
      if (fresh == '0) fresh = NRM_W'(1);
      nf_r         <= fresh;
      pay_r.p      <= acc_r;
      pay_r.pivot  <= tone_pivot_r;
      pay_r.done   <= tone_done_r;
      pay_r.active <= tone_active_r;
    end
  end

  assign o_rs_valid = rs_req_r;
  assign o_rs_x     = nf_r;
  assign o_rs_pay   = pay_r;

  // rows wait for their update in a delay RAM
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
    c0_row_r <= row_t'(buf_data);
    side_r   <= side_t'(side_data);
  end

  // row valid and index delayed by k cycles in entry k - 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dly_v_r <= '0;
    end else begin
      dly_v_r <= {dly_v_r[DLY-2:0], a_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    dly_idx_r <= {dly_idx_r[DLY-2:0], a_idx_r};
  end

  assign c_first    = dly_v_r[TAP_C1-1] && (dly_idx_r[TAP_C1-1] == '0);
  assign side_first = dly_v_r[TAP_SIDE-1] && (dly_idx_r[TAP_SIDE-1] == '0);

  // entries of R and the downdated norms
  always_ff @(posedge i_clk) begin
    if (i_rs_valid) begin
      for (int s = 0; s < MS; s++) begin
        for (int c = 0; c < 2; c++) begin
          c_r[s][c] <= round_shift_p(i_rs_pay.p[s][c], i_rs_j);
        end
      end
      my_r          <= MY_W'(i_rs_m) * MY_W'(i_rs_y);
      fj_r          <= FJ_W'(round_shift_u(i_floor_v, i_rs_j));
      b_y_r[1]      <= i_rs_y;
      b_j_r[1]      <= i_rs_j;
      b_pivot_r[1]  <= i_rs_pay.pivot;
      b_done_r[1]   <= i_rs_pay.done;
      b_active_r[1] <= i_rs_pay.active;
    end
  end

  assign r_round = ((MY_W + 1)'(my_r) + ((MY_W + 1)'(1) << (30 - int'(b_j_r[1])))) >>
                   (31 - int'(b_j_r[1]));

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MS; s++) begin
      for (int c = 0; c < 2; c++) begin
        cy_r[s][c] <= $signed({{(CY_W - C_W) {c_r[s][c][C_W-1]}}, c_r[s][c]}) *
            $signed({{(CY_W - RS_Y_W) {1'b0}}, b_y_r[1]});
      end
    end
    fy_r <= (FJ_W + RS_Y_W)'(fj_r) * (FJ_W + RS_Y_W)'(b_y_r[1]);
    if (r_round == '0) r_diag_r <= R_W'(1);
    else if (r_round > (MY_W + 1)'({R_W{1'b1}})) r_diag_r <= {R_W{1'b1}};
    else r_diag_r <= R_W'(r_round);
    b_y_r[2]      <= b_y_r[1];
    b_j_r[2]      <= b_j_r[1];
    b_pivot_r[2]  <= b_pivot_r[1];
    b_done_r[2]   <= b_done_r[1];
    b_active_r[2] <= b_active_r[1];
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MS; s++) begin
      if (b_done_r[2][s] || (SLOT_W'(s) == b_pivot_r[2])) begin
        rv_r[s] <= '0;
      end else begin
        rv_r[s].re <= sat_rv(cy_r[s][0]);
        rv_r[s].im <= sat_rv(cy_r[s][1]);
      end
    end
    snrp_r        <= SNRP_W'(r_diag_r) * SNRP_W'(i_inv_m);
    s2r_r         <= FJ_W'((fy_r + (FJ_W + RS_Y_W)'(1 << 16)) >> 17);
    b_pivot_r[3]  <= b_pivot_r[2];
    b_done_r[3]   <= b_done_r[2];
    b_active_r[3] <= b_active_r[2];
  end

  assign snr_round = ((SNRP_W + 1)'(snrp_r) + (SNRP_W + 1)'(1 << 16)) >> 17;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MS; s++) begin
      rsq_r[s] <= (SQ_W + 1)'(SQ_W'(rv_r[s].re * rv_r[s].re)) +
                  (SQ_W + 1)'(SQ_W'(rv_r[s].im * rv_r[s].im));
    end
    snr_r  <= (snr_round > (SNRP_W + 1)'({SNR_W{1'b1}})) ? {SNR_W{1'b1}} : SNR_W'(snr_round);
    gain_r <= (FJ_W'(r_diag_r) > s2r_r) ? R_W'(FJ_W'(r_diag_r) - s2r_r) : '0;
  end

  // downdate with the norms that travelled with the tone
  always_comb begin
    done_next = b_done_r[3];
    done_next[SLOT_IDX_W'(b_pivot_r[3])] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (side_first) begin
      for (int s = 0; s < MS; s++) begin
        if (NRM_W'(rsq_r[s]) >= side_r.norm[s]) norm_dd_r[s] <= '0;
        else norm_dd_r[s] <= side_r.norm[s] - NRM_W'(rsq_r[s]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dd_first_r <= 1'b0;
    else dd_first_r <= side_first;
  end

  // pick the next pivot, the lowest slot on a tie
  always_ff @(posedge i_clk) begin
    if (dd_first_r) begin
      for (int h = 0; h < (MS + 1) / 2; h++) begin
        if (2 * h + 1 >= MS || done_next[2*h+1] ||
          (!done_next[2*h] && norm_dd_r[2*h] <= norm_dd_r[2*h+1])) begin
          half_r[h]      <= SLOT_W'(2 * h);
          half_done_r[h] <= done_next[2*h];
        end else begin
          half_r[h]      <= SLOT_W'(2 * h + 1);
          half_done_r[h] <= 1'b0;
        end
      end
      if (MS < 3) begin
        half_r[1]      <= '0;
        half_done_r[1] <= 1'b1;
      end
    end
  end

  assign next_pivot = (half_done_r[1] || (!half_done_r[0] &&
                       norm_dd_r[SLOT_IDX_W'(half_r[0])] <= norm_dd_r[SLOT_IDX_W'(half_r[1])])) ? half_r[0]
                                                                                : half_r[1];

  // update parameters of the tone, latched with its first row
  always_ff @(posedge i_clk) begin
    if (c_first) begin
      c_pivot_r <= b_pivot_r[3];
      c_keep_r  <= ~done_next;
      c_y_r     <= b_y_r[2];
      c_j_r     <= b_j_r[2];
    end
    if (c2_valid_r && (c2_idx_r == '0)) c_rv_r <= rv_r;
  end

  // scale the pivot entry into q
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= dly_v_r[TAP_C1-1];
      c2_valid_r <= c1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [SLOT_IDX_W-1:0] p;
    p = SLOT_IDX_W'((dly_idx_r[TAP_C1-1] == '0) ? b_pivot_r[3] : c_pivot_r);
    c1_idx_r <= dly_idx_r[TAP_C1-1];
    c1_row_r <= c0_row_r;
    gp_r[0] <= GP_W'(c0_row_r[p].re) * $signed(
        GP_W'((dly_idx_r[TAP_C1-1] == '0) ? b_y_r[2] : c_y_r)
    );
    gp_r[1] <= GP_W'(c0_row_r[p].im) * $signed(
        GP_W'((dly_idx_r[TAP_C1-1] == '0) ? b_y_r[2] : c_y_r)
    );
  end

  always_ff @(posedge i_clk) begin
    c2_idx_r <= c1_idx_r;
    c2_row_r <= c1_row_r;
    for (int c = 0; c < 2; c++) g_r[c] <= sat_g(gp_r[c], c_j_r);
  end

  // subtract r q from every remaining slot
  for (genvar s = 0; s < MS; s++) begin : g_upd
    oui_cmul #(
        .A_W(RV_W),
        .B_W(G_W)
    ) u_cmul (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (c2_valid_r),
        .i_a_re  ((c2_idx_r == '0) ? rv_r[s].re : c_rv_r[s].re),
        .i_a_im  ((c2_idx_r == '0) ? rv_r[s].im : c_rv_r[s].im),
        .i_b_re  (g_r[0]),
        .i_b_im  (g_r[1]),
        .i_conj_b(1'b0),
        .o_valid (upd_valid[s]),
        .o_p_re  (upd_re[s]),
        .o_p_im  (upd_im[s])
    );
  end

  always_ff @(posedge i_clk) begin
    c3_row_r <= c2_row_r;
    c3_idx_r <= c2_idx_r;
    c4_row_r <= c3_row_r;
    c4_idx_r <= c3_idx_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c5_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      c5_valid_r  <= &upd_valid;
      out_valid_r <= c5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c5_idx_r <= c4_idx_r;
    c5_row_r <= c4_row_r;
    for (int s = 0; s < MS; s++) begin
      t_r[s][0] <= (UPD_W - 15)'((upd_re[s] + UPD_W'(1 << 15)) >>> 16);
      t_r[s][1] <= (UPD_W - 15)'((upd_im[s] + UPD_W'(1 << 15)) >>> 16);
    end
  end

  always_ff @(posedge i_clk) begin
    out_idx_r <= c5_idx_r;
    for (int s = 0; s < MS; s++) begin
      if (keep[s]) begin
        out_row_r[s].re <= sat_v((V_W + 2)'(c5_row_r[s].re) - (V_W + 2)'(t_r[s][0]));
        out_row_r[s].im <= sat_v((V_W + 2)'(c5_row_r[s].im) - (V_W + 2)'(t_r[s][1]));
      end else begin
        out_row_r[s] <= '0;
      end
    end
  end

  assign keep = (c5_idx_r == '0) ? c_keep_r : keep_out_r;

  always_ff @(posedge i_clk) begin
    if (c5_valid_r && (c5_idx_r == '0)) keep_out_r <= c_keep_r;
  end

  // travelling state for the next step
  always_ff @(posedge i_clk) begin
    if (side_first) begin
      out_side_r            <= side_r;
      out_side_r.rrow[STEP] <= rv_r;
    end
    if (c5_valid_r && (c5_idx_r == '0)) begin
      out_side_r.norm  <= norm_dd_r;
      out_side_r.done  <= c_keep_r ^ {MS{1'b1}};
      out_side_r.pivot <= next_pivot;
    end
  end

  // layer of this step, written once the antenna rows of q are known
  always_ff @(posedge i_clk) begin
    if (c2_valid_r && (c2_idx_r < ROW_IDX_W'(NUM_ANT))) begin
      q_col_r[c2_idx_r[1:0]].re <= Q_W'(sat_q14(g_r[0]));
      q_col_r[c2_idx_r[1:0]].im <= Q_W'(sat_q14(g_r[1]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_valid_r <= 1'b0;
    end else begin
      layer_valid_r <= c3_idx_r == ROW_IDX_W'(NUM_ANT - 1) && upd_valid_d1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) upd_valid_d1_r <= 1'b0;
    else upd_valid_d1_r <= c2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (c3_idx_r == ROW_IDX_W'(NUM_ANT - 1) && upd_valid_d1_r) begin
      layer_meta_r <= out_side_r.meta;
      layer_r      <= '0;
      if (b_active_r[3]) begin
        layer_r.q      <= q_col_r;
        layer_r.r_diag <= r_diag_r;
        layer_r.r_gain <= gain_r;
        layer_r.snr    <= snr_r;
        layer_r.order  <= b_pivot_r[3];
        for (int l = 0; l < STEP; l++) begin
          layer_r.r_col[l].re <= sat_r(out_side_r.rrow[l][SLOT_IDX_W'(b_pivot_r[3])].re);
          layer_r.r_col[l].im <= sat_r(out_side_r.rrow[l][SLOT_IDX_W'(b_pivot_r[3])].im);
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

  // house rounding of the floor by the square root exponent
  function automatic logic [NRM_W-1:0] round_shift_u(logic [NRM_W-1:0] x, logic [RS_J_W-1:0] d);
    if (d == '0) return x;
    return NRM_W'(((NRM_W + 1)'(x) + ((NRM_W + 1)'(1) << (d - 1'b1))) >> d);
  endfunction

  // house rounding of P by the square root exponent
  function automatic logic signed [P_W-1:0] round_shift_p(logic signed [P_W-1:0] x,
                                                          logic [RS_J_W-1:0] d);
    logic signed [P_W:0] biased;
    if (d == '0) return x;
    biased = (P_W + 1)'(x) + ((P_W + 1)'(1) <<< (d - 1'b1));
    return P_W'(biased >>> d);
  endfunction

  function automatic logic signed [RV_W-1:0] sat_rv(logic signed [CY_W-1:0] x);
    logic signed [CY_W-15:0] rounded;
    rounded = (CY_W - 14)'((x + CY_W'(1 << 14)) >>> 15);
    if (rounded > (CY_W - 14)'((1 <<< (RV_W - 1)) - 1)) return RV_W'((1 <<< (RV_W - 1)) - 1);
    if (rounded < -(CY_W - 14)'(1 <<< (RV_W - 1))) return RV_W'(-(1 <<< (RV_W - 1)));
    return RV_W'(rounded);
  endfunction

  function automatic logic signed [G_W-1:0] sat_g(logic signed [GP_W-1:0] x, logic [RS_J_W-1:0] d);
    logic signed [GP_W+1:0] doubled;
    logic signed [GP_W+1:0] rounded;
    doubled = (GP_W + 2)'(x) <<< 1;
    rounded = (d == '0) ? doubled : (doubled + ((GP_W + 2)'(1) <<< (d - 1'b1))) >>> d;
    if (rounded > (GP_W + 2)'((1 <<< (G_W - 1)) - 1)) return G_W'((1 <<< (G_W - 1)) - 1);
    if (rounded < -(GP_W + 2)'(1 <<< (G_W - 1))) return G_W'(-(1 <<< (G_W - 1)));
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
  // the shared unit answers every request of this step
  a_rsqrt_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rs_valid |-> ##(RS_LAT) i_rs_valid);
`endif

endmodule
