// Per-tone terms of a column step

module oui_sqrd_coef
  import oui_pkg::*;
  import oui_sqrd_pkg::*;
#(
    parameter  int OTHERS  = MAX_STREAMS - 1,
    localparam int OTHER_N = (OTHERS > 0) ? OTHERS : 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // pass constants
    input  logic [  NRM_W-1:0]           i_floor_v,
    input  logic [ RS_Y_W-1:0]           i_inv_m,
    // accumulated tone, the pivot norm and P of the other columns
    input  logic                         i_valid,
    input  p_t                           i_pivot_norm,
    // The last step has no other column and leaves these unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  p_t   [OTHER_N-1:0][     1:0] i_p,
    input  logic [OTHER_N-1:0]           i_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_active,
    // shared reciprocal square root
    output logic                         o_rs_valid,
    output logic [ RS_X_W-1:0]           o_rs_x,
    input  logic                         i_rs_valid,
    input  logic [ RS_M_W-1:0]           i_rs_m,
    input  logic [ RS_J_W-1:0]           i_rs_j,
    input  logic [ RS_Y_W-1:0]           i_rs_y,
    // done marks of the tone at R
    output logic [OTHER_N-1:0]           o_done,
    // results
    output logic                         o_layer_active,
    output rv_t  [OTHER_N-1:0]           o_rv,
    output logic [    R_W-1:0]           o_r_diag,
    output logic [    R_W-1:0]           o_r_gain,
    output logic [  SNR_W-1:0]           o_snr,
    output logic [OTHER_N-1:0][2*RV_W:0] o_rv_square
);

  localparam int POSITION_W = $clog2(RS_X_W);
  localparam int FLOOR_ROUNDED_W = 24;
  localparam int C_PRODUCT_W = P_W + RS_Y_W;
  localparam int FLOOR_PRODUCT_W = FLOOR_ROUNDED_W + RS_Y_W;
  localparam int M_PRODUCT_W = RS_M_W + RS_Y_W;
  localparam int SQUARE_W = 2 * RV_W;

  typedef struct packed {
    logic [FLOOR_ROUNDED_W-1:0] floor_rounded;
    logic [RS_J_W-1:0]          j;
    logic                       active;
  } entry_t;

  // Request and round by j. Cycle R is the cycle in which the shared unit answers. The done
  // marks are valid in cycle R only. rv, r_diag and active are ready at R + 3, r_gain at
  // R + 4, and snr and the squared entries at R + 6, and each is held until the next tone
  // arrives eight cycles later.
  logic                         rs_request_r;
  logic   [          NRM_W-1:0] pivot_norm_r;
  logic                         active_in_r;
  logic   [     POSITION_W-1:0] lead;
  logic                         j_valid_r;
  logic   [         RS_J_W-1:0] j_r;
  logic                         biased_valid_r;
  logic   [         RS_J_W-1:0] biased_j_r;
  logic   [            NRM_W:0] floor_biased_r;
  entry_t                       entry_in;
  entry_t                       buffer_r       [2];
  logic                         wr_ptr_r;
  logic                         rd_ptr_r;
  entry_t                       entry;

  // after the answer
  logic                         valid1;
  logic   [         RS_J_W-1:0] j1;
  logic                         active1;
  logic                         valid2;
  logic   [         RS_J_W-1:0] j2;
  logic                         active2;
  logic                         active_r;
  logic   [FLOOR_PRODUCT_W-1:0] floor_y;
  logic   [    M_PRODUCT_W-1:0] m_y_r;
  logic   [      M_PRODUCT_W:0] r_biased_r;
  logic   [      M_PRODUCT_W:0] r_round;
  logic   [            R_W-1:0] r_diag_r;
  logic   [FLOOR_ROUNDED_W-1:0] mmse_bias_r;
  logic   [            R_W-1:0] gain_r;

  // clamp the fresh pivot norm and send it to the shared unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rs_request_r <= 1'b0;
    else rs_request_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      logic [NRM_W-1:0] fresh;
      fresh = NRM_W'(i_pivot_norm);
      if (fresh < i_floor_v) fresh = i_floor_v;
      if (fresh == '0) fresh = NRM_W'(1);
      pivot_norm_r <= fresh;
      active_in_r  <= i_active;
    end
  end

  assign o_rs_valid = rs_request_r;
  assign o_rs_x     = pivot_norm_r;

  // find the exponent j of the shared unit here as well
  always_comb begin
    lead = '0;
    for (int i = 0; i < RS_X_W; i++) begin
      if (pivot_norm_r[i]) lead = POSITION_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      j_valid_r <= 1'b0;
      biased_valid_r <= 1'b0;
    end else begin
      j_valid_r <= rs_request_r;
      biased_valid_r <= j_valid_r;
    end
  end

  always_ff @(posedge i_clk) j_r <= RS_J_W'(lead >> 1);

  // Round the floor by j while the shared unit computes y. This needs j only, so the rounded
  // values wait in a two-entry buffer for the answer.
  always_ff @(posedge i_clk) begin
    floor_biased_r <= (NRM_W + 1)'(i_floor_v)
                      + ((j_r == '0) ? '0 : ((NRM_W + 1)'(1) << (j_r - 1'b1)));
    biased_j_r <= j_r;
  end

  always_comb begin
    entry_in.floor_rounded = FLOOR_ROUNDED_W'(floor_biased_r >> biased_j_r);
    entry_in.j             = biased_j_r;
    entry_in.active        = active_in_r;
  end

  // hold up to two tones until their answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= 1'b0;
      rd_ptr_r <= 1'b0;
    end else begin
      if (biased_valid_r) wr_ptr_r <= !wr_ptr_r;
      if (i_rs_valid) rd_ptr_r <= !rd_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (biased_valid_r) buffer_r[wr_ptr_r] <= entry_in;
  end

  assign entry = buffer_r[rd_ptr_r];

  // form f y over R + 1 and R + 2, and m y in R + 1
  oui_sqrd_mul #(
      .A_W(FLOOR_ROUNDED_W),
      .B_W(RS_Y_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_floor_product (
      .i_clk(i_clk),
      .i_a  (entry.floor_rounded),
      .i_b  (i_rs_y),
      .o_p  (floor_y)
  );

  always_ff @(posedge i_clk) m_y_r <= M_PRODUCT_W'(i_rs_m) * M_PRODUCT_W'(i_rs_y);

  // carry the tone along the products
  oui_delay #(
      .WIDTH(RS_J_W + 1),
      .DEPTH(1)
  ) u_tone1_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rs_valid),
      .i_data ({entry.j, entry.active}),
      .o_valid(valid1),
      .o_data ({j1, active1})
  );

  oui_delay #(
      .WIDTH(RS_J_W + 1),
      .DEPTH(1)
  ) u_tone2_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid1),
      .i_data ({j1, active1}),
      .o_valid(valid2),
      .o_data ({j2, active2})
  );

  // add the rounding bias of r_diag in R + 2
  always_ff @(posedge i_clk) begin
    r_biased_r <= (M_PRODUCT_W + 1)'(m_y_r) + ((M_PRODUCT_W + 1)'(1) << (30 - int'(j1)));
  end

  assign r_round = r_biased_r >> (31 - int'(j2));

  // Form r_diag and the MMSE bias of r_gain in R + 3 and hold them for the tone. What follows
  // them needs no enable.
  always_ff @(posedge i_clk) begin
    if (valid2) begin
      active_r <= active2;
      if (r_round == '0) r_diag_r <= R_W'(1);
      else if (r_round > (M_PRODUCT_W + 1)'({R_W{1'b1}})) r_diag_r <= {R_W{1'b1}};
      else r_diag_r <= R_W'(r_round);
      mmse_bias_r <= FLOOR_ROUNDED_W'((floor_y + FLOOR_PRODUCT_W'(1 << 16)) >> 17);
    end
  end

  // form r_gain and snr in R + 4 to R + 6
  always_ff @(posedge i_clk) begin
    gain_r <= (FLOOR_ROUNDED_W'(r_diag_r) > mmse_bias_r) ? R_W'(FLOOR_ROUNDED_W'(r_diag_r) - mmse_bias_r) : '0;
  end

  oui_sqrd_snr u_snr (
      .i_clk   (i_clk),
      .i_r_diag(r_diag_r),
      .i_inv_m (i_inv_m),
      .o_snr   (o_snr)
  );

  // form the entries of R of the other columns
  if (OTHERS > 0) begin : g_other
    typedef logic signed [P_W:0] p_biased_t;

    p_t        [OTHERS-1:0][       1:0]                  p_r;
    logic      [OTHERS-1:0]                              done_in_r;
    p_biased_t [OTHERS-1:0][       1:0]                  p_biased_r;
    logic      [OTHERS-1:0]                              done_biased_r;
    p_t        [OTHERS-1:0][       1:0]                  c_in;
    p_t        [OTHERS-1:0][       1:0]                  c_buffer_r    [2];
    logic      [OTHERS-1:0]                              done_buffer_r [2];
    logic      [OTHERS-1:0]                              done_answer_r [2];
    logic      [OTHERS-1:0][       1:0][C_PRODUCT_W-1:0] c_y;
    rv_t       [OTHERS-1:0]                              rv_r;
    logic      [OTHERS-1:0][       1:0][   SQUARE_W-1:0] square;
    logic      [OTHERS-1:0][SQUARE_W:0]                  rv_square_r;

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        p_r       <= i_p[OTHERS-1:0];
        done_in_r <= i_done[OTHERS-1:0];
      end
    end

    // round P by j beside the floor
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < OTHERS; i++) begin
        for (int c = 0; c < 2; c++) begin
          p_biased_r[i][c] <= (P_W + 1)'(p_r[i][c])
                              + ((j_r == '0) ? '0 : ((P_W + 1)'(1) <<< (j_r - 1'b1)));
        end
      end
      done_biased_r <= done_in_r;
    end

    always_comb begin
      for (int i = 0; i < OTHERS; i++) begin
        for (int c = 0; c < 2; c++) c_in[i][c] = P_W'(p_biased_r[i][c] >>> biased_j_r);
      end
    end

    always_ff @(posedge i_clk) begin
      if (biased_valid_r) begin
        c_buffer_r[wr_ptr_r]    <= c_in;
        done_buffer_r[wr_ptr_r] <= done_biased_r;
      end
    end

    assign o_done = done_buffer_r[rd_ptr_r];

    // form c y over R + 1 and R + 2
    for (genvar i = 0; i < OTHERS; i++) begin : g_c_y
      for (genvar c = 0; c < 2; c++) begin : g_part
        oui_sqrd_mul #(
            .A_W(P_W),
            .B_W(RS_Y_W),
            .A_SIGNED(1'b1),
            .B_SIGNED(1'b0)
        ) u_c_product (
            .i_clk(i_clk),
            .i_a  (c_buffer_r[rd_ptr_r][i][c]),
            .i_b  (i_rs_y),
            .o_p  (c_y[i][c])
        );
      end
    end

    always_ff @(posedge i_clk) begin
      done_answer_r[0] <= o_done;
      done_answer_r[1] <= done_answer_r[0];
    end

    // round and saturate rv in R + 3
    always_ff @(posedge i_clk) begin
      if (valid2) begin
        for (int i = 0; i < OTHERS; i++) begin
          if (done_answer_r[1][i]) begin
            rv_r[i] <= '0;
          end else begin
            rv_r[i].re <= sat_rv(c_y[i][0]);
            rv_r[i].im <= sat_rv(c_y[i][1]);
          end
        end
      end
    end

    // square the entries for the downdate in R + 4 to R + 6
    for (genvar i = 0; i < OTHERS; i++) begin : g_square
      oui_sqrd_mul #(
          .A_W(RV_W),
          .B_W(RV_W),
          .A_SIGNED(1'b1),
          .B_SIGNED(1'b1)
      ) u_square_re (
          .i_clk(i_clk),
          .i_a  (rv_r[i].re),
          .i_b  (rv_r[i].re),
          .o_p  (square[i][0])
      );

      oui_sqrd_mul #(
          .A_W(RV_W),
          .B_W(RV_W),
          .A_SIGNED(1'b1),
          .B_SIGNED(1'b1)
      ) u_square_im (
          .i_clk(i_clk),
          .i_a  (rv_r[i].im),
          .i_b  (rv_r[i].im),
          .o_p  (square[i][1])
      );
    end

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < OTHERS; i++)
      rv_square_r[i] <= (SQUARE_W + 1)'(square[i][0]) + (SQUARE_W + 1)'(square[i][1]);
    end

    assign o_rv        = rv_r;
    assign o_rv_square = rv_square_r;
  end else begin : g_pivot_only
    assign o_done      = '0;
    assign o_rv        = '0;
    assign o_rv_square = '0;
  end

  assign o_layer_active = active_r;
  assign o_r_diag       = r_diag_r;
  assign o_r_gain       = gain_r;

  // round c y by 15 bits and saturate
  function automatic logic signed [RV_W-1:0] sat_rv(logic signed [C_PRODUCT_W-1:0] x);
    logic signed [C_PRODUCT_W-15:0] rounded;
    rounded = (C_PRODUCT_W - 14)'((x + C_PRODUCT_W'(1 << 14)) >>> 15);
    if (rounded > (C_PRODUCT_W - 14)'((1 <<< (RV_W - 1)) - 1)) return RV_W'((1 <<< (RV_W - 1)) - 1);
    if (rounded < -(C_PRODUCT_W - 14)'(1 <<< (RV_W - 1))) return RV_W'(-(1 <<< (RV_W - 1)));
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
  logic [1:0] pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      if (i_rs_valid) pending_r[rd_ptr_r] <= 1'b0;
      if (biased_valid_r) pending_r[wr_ptr_r] <= 1'b1;
    end
  end

  a_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      biased_valid_r |-> !pending_r[wr_ptr_r] || (i_rs_valid && (rd_ptr_r == wr_ptr_r)));

  a_buffer_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rs_valid |-> pending_r[rd_ptr_r]);
`endif

endmodule
