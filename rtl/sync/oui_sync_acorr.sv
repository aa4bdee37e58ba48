// Lag-32 auto-correlation detector

module oui_sync_acorr
  import oui_pkg::*;
  import oui_sync_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_in_valid,
    input  smp_set_t                    i_in_data,
    input  det_meta_t                   i_meta,
    output logic                        o_valid,
    output det_meta_t                   o_meta,
    output logic                        o_ok,
    output logic signed [DET_SUM_W-1:0] o_c_re,
    output logic signed [DET_SUM_W-1:0] o_c_im,
    output logic        [DET_SUM_W-1:0] o_p
);

  localparam int SLOTS = 2 * NUM_ANT;
  localparam int CMUL_LAT = 2;
  localparam int SLOT_CHAIN = SLOTS + CMUL_LAT;
  localparam int STAGES = 8;
  localparam int SQ_W = 2 * DET_NORM_W;
  localparam int ROUND_W = ACC_W - DET_SHIFT;
  localparam int TOP_W = $clog2(DET_SUM_W);
  localparam int WIDE_W = DET_SUM_W + DET_NORM_W;
  localparam int NORM_TOP = DET_NORM_W - 2;

  typedef struct packed {
    logic signed [DET_C_W-1:0] re;
    logic signed [DET_C_W-1:0] im;
    logic [DET_P_W-1:0]        p;
  } corr_t;

  // history and the sample under work
  smp_set_t                        hist_r         [DET_LAG];
  smp_set_t                        cur_r;
  smp_set_t                        dly_r;
  det_meta_t                       meta_in_r;
  det_meta_t                       meta_slot_r;
  det_meta_t                       meta_r         [ STAGES];
  logic        [   SLOT_CHAIN-1:0] slot_r;
  logic        [       STAGES-1:0] stage_r;

  // product accumulation
  logic                            mul_valid;
  logic signed [        SMP_W-1:0] mul_a_re;
  logic signed [        SMP_W-1:0] mul_a_im;
  logic signed [        SMP_W-1:0] mul_b_re;
  logic signed [        SMP_W-1:0] mul_b_im;
  logic                            prod_valid;
  logic signed [       PROD_W-1:0] prod_re;
  logic signed [       PROD_W-1:0] prod_im;
  logic signed [        ACC_W-1:0] acc_re_r;
  logic signed [        ACC_W-1:0] acc_im_r;
  logic signed [        ACC_W-1:0] acc_p_r;
  logic        [$clog2(SLOTS)-1:0] slot_idx;

  // window sums
  corr_t                           corr_r;
  corr_t                           chist_r        [DET_WIN];
  logic signed [        DET_C_W:0] diff_re_r;
  logic signed [        DET_C_W:0] diff_im_r;
  logic signed [        DET_P_W:0] diff_p_r;
  logic signed [    DET_SUM_W-1:0] sum_re_r;
  logic signed [    DET_SUM_W-1:0] sum_im_r;
  logic        [    DET_SUM_W-1:0] sum_p_r;

  // normalized compare
  logic        [    DET_SUM_W-1:0] phist_r        [DET_LAG];
  logic        [    DET_SUM_W-1:0] sum_pd_r;
  logic        [    DET_SUM_W-1:0] both_p;
  logic        [        TOP_W-1:0] top;
  logic                            shift_right_r;
  logic        [        TOP_W-1:0] shift_amount_r;
  logic signed [       WIDE_W-1:0] wide_re;
  logic signed [       WIDE_W-1:0] wide_im;
  logic        [   DET_NORM_W-1:0] wide_p;
  logic        [   DET_NORM_W-1:0] wide_pd;
  logic                            enough_r;
  logic                            enough_sq_r;
  logic                            enough_cmp_r;
  logic signed [   DET_NORM_W-1:0] norm_re_r;
  logic signed [   DET_NORM_W-1:0] norm_im_r;
  logic        [   DET_NORM_W-1:0] norm_p_r;
  logic        [   DET_NORM_W-1:0] norm_pd_r;
  logic        [         SQ_W-1:0] sq_re_r;
  logic        [         SQ_W-1:0] sq_im_r;
  logic        [   DET_NORM_W-1:0] sq_p_r;
  logic        [         SQ_W-1:0] lhs_r;
  logic        [         SQ_W-1:0] rhs_r;
  logic                            ok_r;
  logic                            valid_r;

  // round a product sum to the per-sample width
  function automatic logic signed [DET_C_W-1:0] round_corr(logic signed [ACC_W-1:0] value);
    logic signed [ROUND_W-1:0] rounded;
    rounded = ROUND_W'((value + ACC_W'(1 << (DET_SHIFT - 1))) >>> DET_SHIFT);
    if (rounded > ROUND_W'((1 << (DET_C_W - 1)) - 1)) return {1'b0, {(DET_C_W - 1) {1'b1}}};
    if (rounded < -ROUND_W'(1 << (DET_C_W - 1))) return {1'b1, {(DET_C_W - 1) {1'b0}}};
    return DET_C_W'(rounded);
  endfunction

  // clamp a shifted window sum to the normalized width
  function automatic logic signed [DET_NORM_W-1:0] clamp_norm(logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'((1 << (DET_NORM_W - 1)) - 1)) return {1'b0, {(DET_NORM_W - 1) {1'b1}}};
    if (value < -WIDE_W'(1 << (DET_NORM_W - 1))) return {1'b1, {(DET_NORM_W - 1) {1'b0}}};
    return DET_NORM_W'(value);
  endfunction

  // capture the sample and its lag-32 partner, shift the history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < DET_LAG; k++) hist_r[k] <= '0;
    end else if (i_in_valid) begin
      hist_r[0] <= i_in_data;
      for (int k = 1; k < DET_LAG; k++) hist_r[k] <= hist_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_in_valid) begin
      cur_r     <= i_in_data;
      dly_r     <= hist_r[DET_LAG-1];
      meta_in_r <= i_meta;
    end
  end

  // step through eight product slots, correlation first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_r <= '0;
    else slot_r <= {slot_r[SLOT_CHAIN-2:0], i_in_valid};
  end

  always_comb begin
    slot_idx = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (slot_r[k]) slot_idx = ($clog2(SLOTS))'(k);
    end
  end

  assign mul_valid = |slot_r[SLOTS-1:0];
  assign mul_a_re  = cur_r[slot_idx[1:0]].re;
  assign mul_a_im  = cur_r[slot_idx[1:0]].im;
  assign mul_b_re  = slot_idx[2] ? cur_r[slot_idx[1:0]].re : dly_r[slot_idx[1:0]].re;
  assign mul_b_im  = slot_idx[2] ? cur_r[slot_idx[1:0]].im : dly_r[slot_idx[1:0]].im;

  oui_cmul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_cmul (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (mul_valid),
      .i_a_re  (mul_a_re),
      .i_a_im  (mul_a_im),
      .i_b_re  (mul_b_re),
      .i_b_im  (mul_b_im),
      .i_conj_b(1'b1),
      .o_valid (prod_valid),
      .o_p_re  (prod_re),
      .o_p_im  (prod_im)
  );

  // sum the four antennas of each product kind
  always_ff @(posedge i_clk) begin
    if (slot_r[CMUL_LAT]) begin
      acc_re_r <= ACC_W'(prod_re);
      acc_im_r <= ACC_W'(prod_im);
    end else if (|slot_r[CMUL_LAT+NUM_ANT-1:CMUL_LAT+1]) begin
      acc_re_r <= acc_re_r + ACC_W'(prod_re);
      acc_im_r <= acc_im_r + ACC_W'(prod_im);
    end
    if (slot_r[CMUL_LAT+NUM_ANT]) begin
      acc_p_r <= ACC_W'(prod_re);
    end else if (|slot_r[SLOT_CHAIN-1:CMUL_LAT+NUM_ANT+1]) begin
      acc_p_r <= acc_p_r + ACC_W'(prod_re);
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_r[SLOTS-1]) meta_slot_r <= meta_in_r;
  end

  // stage the valids after the last product
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_r <= '0;
    else stage_r <= {stage_r[STAGES-2:0], slot_r[SLOT_CHAIN-1]};
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[0]) meta_r[0] <= meta_slot_r;
    for (int s = 1; s < STAGES; s++) begin
      if (stage_r[s]) meta_r[s] <= meta_r[s-1];
    end
  end

  // round to the per-sample terms
  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      corr_r.re <= round_corr(acc_re_r);
      corr_r.im <= round_corr(acc_im_r);
      corr_r.p  <= DET_P_W'((acc_p_r + ACC_W'(1 << (DET_SHIFT - 1))) >>> DET_SHIFT);
    end
  end

  // subtract the oldest term of the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < DET_WIN; k++) chist_r[k] <= '0;
    end else if (stage_r[1]) begin
      chist_r[0] <= corr_r;
      for (int k = 1; k < DET_WIN; k++) chist_r[k] <= chist_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      diff_re_r <= (DET_C_W + 1)'(corr_r.re) - (DET_C_W + 1)'(chist_r[DET_WIN-1].re);
      diff_im_r <= (DET_C_W + 1)'(corr_r.im) - (DET_C_W + 1)'(chist_r[DET_WIN-1].im);
      diff_p_r  <= $signed({1'b0, corr_r.p}) - $signed({1'b0, chist_r[DET_WIN-1].p});
    end
  end

  // update the running sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_re_r <= '0;
      sum_im_r <= '0;
      sum_p_r  <= '0;
    end else if (stage_r[2]) begin
      sum_re_r <= sum_re_r + DET_SUM_W'(diff_re_r);
      sum_im_r <= sum_im_r + DET_SUM_W'(diff_im_r);
      sum_p_r  <= sum_p_r + DET_SUM_W'(diff_p_r);
    end
  end

  // keep the window power of 32 samples back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < DET_LAG; k++) phist_r[k] <= '0;
    end else if (stage_r[3]) begin
      phist_r[0] <= sum_p_r;
      for (int k = 1; k < DET_LAG; k++) phist_r[k] <= phist_r[k-1];
    end
  end

  // scale both powers to put the top bit of the larger at bit 14, and the correlation with them
  assign both_p = sum_p_r | phist_r[DET_LAG-1];

  always_comb begin
    top = '0;
    for (int b = 0; b < DET_SUM_W; b++) begin
      if (both_p[b]) top = TOP_W'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[3]) begin
      sum_pd_r <= phist_r[DET_LAG-1];
      shift_right_r <= top >= TOP_W'(NORM_TOP);
      shift_amount_r <= (top >= TOP_W'(NORM_TOP)) ? top - TOP_W'(NORM_TOP) : TOP_W'(NORM_TOP) - top;
    end
  end

  assign wide_re = shift_right_r ? WIDE_W'(sum_re_r) >>> shift_amount_r :
                                   WIDE_W'(sum_re_r) <<< shift_amount_r;
  assign wide_im = shift_right_r ? WIDE_W'(sum_im_r) >>> shift_amount_r :
                                   WIDE_W'(sum_im_r) <<< shift_amount_r;
  assign wide_p  = shift_right_r ? DET_NORM_W'(sum_p_r >> shift_amount_r) :
                                   DET_NORM_W'(sum_p_r << shift_amount_r);
  assign wide_pd = shift_right_r ? DET_NORM_W'(sum_pd_r >> shift_amount_r) :
                                   DET_NORM_W'(sum_pd_r << shift_amount_r);

  always_ff @(posedge i_clk) begin
    if (stage_r[4]) begin
      norm_p_r  <= wide_p;
      norm_pd_r <= wide_pd;
      norm_re_r <= clamp_norm(wide_re);
      norm_im_r <= clamp_norm(wide_im);
      enough_r  <= (sum_p_r >= DET_SUM_W'(DET_P_MIN)) && (sum_pd_r >= DET_SUM_W'(DET_P_MIN));
    end
  end

  // square the correlation, multiply the powers
  always_ff @(posedge i_clk) begin
    if (stage_r[5]) begin
      sq_re_r <= SQ_W'(norm_re_r * norm_re_r);
      sq_im_r <= SQ_W'(norm_im_r * norm_im_r);
      sq_p_r <= DET_NORM_W'((SQ_W'(norm_p_r) * SQ_W'(norm_pd_r)) >> DET_NORM_W);
      enough_sq_r <= enough_r;
    end
  end

  // form both sides of the compare
  always_ff @(posedge i_clk) begin
    if (stage_r[6]) begin
      lhs_r <= sq_re_r + sq_im_r;
      rhs_r <= SQ_W'(meta_r[5].thr) * SQ_W'(sq_p_r);
      enough_cmp_r <= enough_sq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[7]) ok_r <= enough_cmp_r && (lhs_r > rhs_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= stage_r[STAGES-1];
  end

  assign o_valid = valid_r;
  assign o_meta  = meta_r[STAGES-1];
  assign o_ok    = ok_r;
  assign o_c_re  = sum_re_r;
  assign o_c_im  = sum_im_r;
  assign o_p     = sum_p_r;

`ifndef SYNTHESIS
  // one sample in the product slots at a time
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_valid |-> !(|slot_r[SLOTS-2:0]));

  // the cmul output lines up with the accumulation slots
  a_prod_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prod_valid == (|slot_r[SLOT_CHAIN-1:CMUL_LAT]));
`endif

endmodule
