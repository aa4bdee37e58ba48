// Per-tone terms of a column step

module oui_sqrd_coef
  import oui_pkg::*;
  import oui_sqrd_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // pass constants
    input  logic    [      NRM_W-1:0]           i_floor_v,
    input  logic    [     RS_Y_W-1:0]           i_inv_m,
    // accumulated tone
    input  logic                                i_valid,
    input  p_word_t                             i_p,
    input  logic    [     SLOT_W-1:0]           i_pivot,
    input  logic    [MAX_STREAMS-1:0]           i_done,
    input  logic                                i_active,
    // shared reciprocal square root
    output logic                                o_rs_valid,
    output logic    [     RS_X_W-1:0]           o_rs_x,
    input  logic                                i_rs_valid,
    input  logic    [     RS_M_W-1:0]           i_rs_m,
    input  logic    [     RS_J_W-1:0]           i_rs_j,
    input  logic    [     RS_Y_W-1:0]           i_rs_y,
    // the tone at R
    output logic    [     SLOT_W-1:0]           o_pivot,
    output logic    [MAX_STREAMS-1:0]           o_done,
    // results
    output logic    [     SLOT_W-1:0]           o_order,
    output logic                                o_layer_active,
    output rv_row_t                             o_rv,
    output logic    [        R_W-1:0]           o_r_diag,
    output logic    [        R_W-1:0]           o_r_gain,
    output logic    [      SNR_W-1:0]           o_snr,
    output logic    [MAX_STREAMS-1:0][2*RV_W:0] o_rsq
);

  localparam int MS = MAX_STREAMS;
  localparam int POS_W = $clog2(RS_X_W);
  localparam int FJ_W = 24;
  localparam int CY_W = P_W + RS_Y_W;
  localparam int FY_W = FJ_W + RS_Y_W;
  localparam int MY_W = RS_M_W + RS_Y_W;
  localparam int SQ_W = 2 * RV_W;
  localparam int TINFO_W = SLOT_W + MS + 1;

  typedef logic signed [P_W:0] pb_t;

  typedef struct packed {
    p_word_t            c;
    logic [FJ_W-1:0]    fj;
    logic [RS_J_W-1:0]  j;
    logic [TINFO_W-1:0] tone;
  } entry_t;

  // Request and round by j. Cycle R is the cycle in which the shared unit answers. The pivot
  // and done bits are valid in cycle R only. rv, r_diag, order and active are ready at R + 3,
  // r_gain at R + 4, and snr and the squared entries at R + 6, and each is held until the next
  // tone arrives eight cycles later.
  logic                                    rs_req_r;
  logic    [  NRM_W-1:0]                   nf_r;
  p_word_t                                 p_r;
  logic    [TINFO_W-1:0]                   tone_r;
  logic    [  POS_W-1:0]                   lead;
  logic                                    j_valid_r;
  logic    [ RS_J_W-1:0]                   j_r;
  logic                                    b_valid_r;
  logic    [ RS_J_W-1:0]                   bj_r;
  pb_t     [     MS-1:0][   1:0]           pb_r;
  logic    [    NRM_W:0]                   fb_r;
  entry_t                                  entry_in;
  entry_t                                  buf_r     [2];
  logic                                    wr_ptr_r;
  logic                                    rd_ptr_r;
  entry_t                                  entry;

  // after the answer
  logic                                    v1;
  logic    [TINFO_W-1:0]                   tone1;
  logic    [ RS_J_W-1:0]                   j1;
  logic                                    v2;
  logic    [TINFO_W-1:0]                   tone2;
  logic    [ RS_J_W-1:0]                   j2;
  logic    [ SLOT_W-1:0]                   order_r;
  logic                                    active_r;
  logic    [     MS-1:0][   1:0][CY_W-1:0] cy;
  logic    [   FY_W-1:0]                   fy;
  logic    [   MY_W-1:0]                   my_r;
  logic    [     MY_W:0]                   rb_r;
  logic    [     MY_W:0]                   r_round;
  logic    [    R_W-1:0]                   r_diag_r;
  logic    [   FJ_W-1:0]                   s2r_r;
  logic    [    R_W-1:0]                   gain_r;
  rv_row_t                                 rv_r;
  logic    [     MS-1:0][   1:0][SQ_W-1:0] sq;
  logic    [     MS-1:0][SQ_W:0]           rsq_r;

  // clamp the fresh pivot norm and send it to the shared unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rs_req_r <= 1'b0;
    else rs_req_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      logic [NRM_W-1:0] fresh;
      fresh = NRM_W'(i_p[SLOT_W'(i_pivot)][0]);
      if (fresh < i_floor_v) fresh = i_floor_v;
      if (fresh == '0) fresh = NRM_W'(1);
      nf_r   <= fresh;
      p_r    <= i_p;
      tone_r <= {i_pivot, i_done, i_active};
    end
  end

  assign o_rs_valid = rs_req_r;
  assign o_rs_x     = nf_r;

  // find the exponent j of the shared unit here as well
  always_comb begin
    lead = '0;
    for (int i = 0; i < RS_X_W; i++) begin
      if (nf_r[i]) lead = POS_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      j_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      j_valid_r <= rs_req_r;
      b_valid_r <= j_valid_r;
    end
  end

  always_ff @(posedge i_clk) j_r <= RS_J_W'(lead >> 1);

  // Round P and the floor by j while the shared unit computes y. This needs j only, so the
  // rounded values wait in a two-entry buffer for the answer.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MS; s++) begin
      for (int c = 0; c < 2; c++) begin
        pb_r[s][c] <= (P_W + 1)'(p_r[s][c]) + ((j_r == '0) ? '0 : ((P_W + 1)'(1) <<< (j_r - 1'b1)));
      end
    end
    fb_r <= (NRM_W + 1)'(i_floor_v) + ((j_r == '0) ? '0 : ((NRM_W + 1)'(1) << (j_r - 1'b1)));
    bj_r <= j_r;
  end

  always_comb begin
    for (int s = 0; s < MS; s++) begin
      for (int c = 0; c < 2; c++) entry_in.c[s][c] = P_W'(pb_r[s][c] >>> bj_r);
    end
    entry_in.fj   = FJ_W'(fb_r >> bj_r);
    entry_in.j    = bj_r;
    entry_in.tone = tone_r;
  end

  // hold up to two tones until their answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= 1'b0;
      rd_ptr_r <= 1'b0;
    end else begin
      if (b_valid_r) wr_ptr_r <= !wr_ptr_r;
      if (i_rs_valid) rd_ptr_r <= !rd_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) buf_r[wr_ptr_r] <= entry_in;
  end

  assign entry   = buf_r[rd_ptr_r];
  assign o_pivot = entry.tone[TINFO_W-1-:SLOT_W];
  assign o_done  = entry.tone[MS:1];

  // R + 1 and R + 2: c y, f y and m y, each over two stages
  for (genvar s = 0; s < MS; s++) begin : g_cy
    for (genvar c = 0; c < 2; c++) begin : g_part
      oui_sqrd_mul #(
          .A_W(P_W),
          .B_W(RS_Y_W),
          .A_SIGNED(1'b1),
          .B_SIGNED(1'b0)
      ) u_cy (
          .i_clk(i_clk),
          .i_a  (entry.c[s][c]),
          .i_b  (i_rs_y),
          .o_p  (cy[s][c])
      );
    end
  end

  oui_sqrd_mul #(
      .A_W(FJ_W),
      .B_W(RS_Y_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_fy (
      .i_clk(i_clk),
      .i_a  (entry.fj),
      .i_b  (i_rs_y),
      .o_p  (fy)
  );

  always_ff @(posedge i_clk) my_r <= MY_W'(i_rs_m) * MY_W'(i_rs_y);

  // carry the tone along the products
  oui_delay #(
      .WIDTH(TINFO_W + RS_J_W),
      .DEPTH(1)
  ) u_t1_dly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rs_valid),
      .i_data ({entry.tone, entry.j}),
      .o_valid(v1),
      .o_data ({tone1, j1})
  );

  oui_delay #(
      .WIDTH(TINFO_W + RS_J_W),
      .DEPTH(1)
  ) u_t2_dly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(v1),
      .i_data ({tone1, j1}),
      .o_valid(v2),
      .o_data ({tone2, j2})
  );

  // R + 2: the rounding bias of r_diag
  always_ff @(posedge i_clk) begin
    rb_r <= (MY_W + 1)'(my_r) + ((MY_W + 1)'(1) << (30 - int'(j1)));
  end

  assign r_round = rb_r >> (31 - int'(j2));

  // R + 3: the entries of R, r_diag and the subtracted term of r_gain, held for the tone;
  // what follows them needs no enable
  always_ff @(posedge i_clk) begin
    logic [SLOT_W-1:0] pivot;
    logic [MS-1:0] done;
    pivot = tone2[TINFO_W-1-:SLOT_W];
    done  = tone2[MS:1];
    if (v2) begin
      order_r  <= pivot;
      active_r <= tone2[0];
    end
    if (v2) begin
      for (int s = 0; s < MS; s++) begin
        if (done[s] || (SLOT_W'(s) == pivot)) begin
          rv_r[s] <= '0;
        end else begin
          rv_r[s].re <= sat_rv(cy[s][0]);
          rv_r[s].im <= sat_rv(cy[s][1]);
        end
      end
      if (r_round == '0) r_diag_r <= R_W'(1);
      else if (r_round > (MY_W + 1)'({R_W{1'b1}})) r_diag_r <= {R_W{1'b1}};
      else r_diag_r <= R_W'(r_round);
      s2r_r <= FJ_W'((fy + FY_W'(1 << 16)) >> 17);
    end
  end

  // R + 4 to R + 6: r_gain, snr and the squared entries
  always_ff @(posedge i_clk) begin
    gain_r <= (FJ_W'(r_diag_r) > s2r_r) ? R_W'(FJ_W'(r_diag_r) - s2r_r) : '0;
  end

  oui_sqrd_snr u_snr (
      .i_clk   (i_clk),
      .i_r_diag(r_diag_r),
      .i_inv_m (i_inv_m),
      .o_snr   (o_snr)
  );

  for (genvar s = 0; s < MS; s++) begin : g_sq
    oui_sqrd_mul #(
        .A_W(RV_W),
        .B_W(RV_W),
        .A_SIGNED(1'b1),
        .B_SIGNED(1'b1)
    ) u_re (
        .i_clk(i_clk),
        .i_a  (rv_r[s].re),
        .i_b  (rv_r[s].re),
        .o_p  (sq[s][0])
    );

    oui_sqrd_mul #(
        .A_W(RV_W),
        .B_W(RV_W),
        .A_SIGNED(1'b1),
        .B_SIGNED(1'b1)
    ) u_im (
        .i_clk(i_clk),
        .i_a  (rv_r[s].im),
        .i_b  (rv_r[s].im),
        .o_p  (sq[s][1])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MS; s++) rsq_r[s] <= (SQ_W + 1)'(sq[s][0]) + (SQ_W + 1)'(sq[s][1]);
  end

  assign o_order        = order_r;
  assign o_layer_active = active_r;
  assign o_rv           = rv_r;
  assign o_r_diag       = r_diag_r;
  assign o_r_gain       = gain_r;
  assign o_rsq          = rsq_r;

  function automatic logic signed [RV_W-1:0] sat_rv(logic signed [CY_W-1:0] x);
    logic signed [CY_W-15:0] rounded;
    rounded = (CY_W - 14)'((x + CY_W'(1 << 14)) >>> 15);
    if (rounded > (CY_W - 14)'((1 <<< (RV_W - 1)) - 1)) return RV_W'((1 <<< (RV_W - 1)) - 1);
    if (rounded < -(CY_W - 14)'(1 <<< (RV_W - 1))) return RV_W'(-(1 <<< (RV_W - 1)));
    return RV_W'(rounded);
  endfunction

`ifndef SYNTHESIS
  // the shared unit answers every request of this step
  a_rsqrt_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rs_valid |-> ##(RS_LAT) i_rs_valid);

  // and its exponent is the one found here
  a_same_j :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rs_valid |-> (entry.j == i_rs_j));

  // an entry is read before the tone after next overwrites it
  logic [1:0] pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      if (i_rs_valid) pend_r[rd_ptr_r] <= 1'b0;
      if (b_valid_r) pend_r[wr_ptr_r] <= 1'b1;
    end
  end

  a_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r |-> !pend_r[wr_ptr_r] || (i_rs_valid && (rd_ptr_r == wr_ptr_r)));

  a_buffer_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rs_valid |-> pend_r[rd_ptr_r]);
`endif

endmodule
