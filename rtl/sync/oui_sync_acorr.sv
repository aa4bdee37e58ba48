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
    output logic                        o_periodic,
    output logic                        o_dominant,
    output logic signed [DET_SUM_W-1:0] o_c_re,
    output logic signed [DET_SUM_W-1:0] o_c_im,
    output logic        [DET_SUM_W-1:0] o_p
);

  localparam int SLOTS = 2 * NUM_ANT;
  localparam int CMUL_LAT = 2;
  localparam int SLOT_CHAIN = SLOTS + CMUL_LAT;
  localparam int STAGES = 8;
  localparam int SQUARE_W = 2 * DET_NORM_W;
  localparam int ROUND_W = ACC_W - DET_SHIFT;
  localparam int TOP_W = $clog2(DET_SUM_W);
  localparam int WIDE_W = DET_SUM_W + DET_NORM_W;
  localparam int NORMALIZED_TOP = DET_NORM_W - 2;
  localparam int HISTORY_DEPTH = DET_WIN + DET_LAG;
  localparam int ADDRESS_W = $clog2(HISTORY_DEPTH);
  localparam int HISTORY_W = $bits(smp_set_t);
  localparam int SET_PTR_W = $clog2(DET_LAG);
  localparam int WINDOW_PTR_W = $clog2(DET_WIN);
  localparam int FILL_W = $clog2(DET_WIN + 1);
  // a fixed threshold of one half, in the units of det_thr
  localparam int HALF_SHIFT = DET_THR_W - 1;

  typedef struct packed {
    logic signed [DET_C_W-1:0] re;
    logic signed [DET_C_W-1:0] im;
    logic [DET_P_W-1:0]        p;
  } correlation_t;

  // window word of the history RAM
  typedef struct packed {
    correlation_t         correlation;
    logic [DET_SUM_W-1:0] power;
  } window_t;

  // history RAM, window words below the lag-32 sets
  logic                             history_write;
  logic         [    ADDRESS_W-1:0] history_write_address;
  logic         [    HISTORY_W-1:0] history_write_data;
  logic                             history_read;
  logic         [    ADDRESS_W-1:0] history_read_address;
  logic         [    HISTORY_W-1:0] history_read_data;
  window_t                          window_read;
  logic         [    SET_PTR_W-1:0] set_pointer_r;
  logic         [ WINDOW_PTR_W-1:0] window_pointer_r;
  logic         [       FILL_W-1:0] fill_r;
  logic                             lag_full_r;
  logic                             window_full_r;

  // the sample under work
  smp_set_t                         current_r;
  smp_set_t                         delayed;
  det_meta_t                        meta_in_r;
  det_meta_t                        meta_slot_r;
  det_meta_t                        meta_r                 [STAGES];
  logic         [   SLOT_CHAIN-1:0] slot_r;
  logic         [       STAGES-1:0] stage_r;

  // product accumulation
  logic                             mul_valid;
  logic signed  [        SMP_W-1:0] mul_a_re;
  logic signed  [        SMP_W-1:0] mul_a_im;
  logic signed  [        SMP_W-1:0] mul_b_re;
  logic signed  [        SMP_W-1:0] mul_b_im;
  logic                             product_valid;
  logic signed  [       PROD_W-1:0] product_re;
  logic signed  [       PROD_W-1:0] product_im;
  logic signed  [        ACC_W-1:0] accumulator_re_r;
  logic signed  [        ACC_W-1:0] accumulator_im_r;
  logic signed  [        ACC_W-1:0] accumulator_p_r;
  logic         [$clog2(SLOTS)-1:0] slot_index;

  // window sums
  correlation_t                     correlation_r;
  correlation_t                     oldest_r;
  logic signed  [        DET_C_W:0] difference_re_r;
  logic signed  [        DET_C_W:0] difference_im_r;
  logic signed  [        DET_P_W:0] difference_p_r;
  logic signed  [    DET_SUM_W-1:0] sum_re_r;
  logic signed  [    DET_SUM_W-1:0] sum_im_r;
  logic         [    DET_SUM_W-1:0] sum_p_r;

  // normalized compare
  logic         [    DET_SUM_W-1:0] power_lag_r;
  logic         [    DET_SUM_W-1:0] sum_p_delayed_r;
  logic         [    DET_SUM_W-1:0] both_p;
  logic         [        TOP_W-1:0] top;
  logic                             shift_right_r;
  logic         [        TOP_W-1:0] shift_amount_r;
  logic signed  [       WIDE_W-1:0] wide_re;
  logic signed  [       WIDE_W-1:0] wide_im;
  logic         [   DET_NORM_W-1:0] wide_p;
  logic         [   DET_NORM_W-1:0] wide_p_delayed;
  logic                             enough_r;
  logic                             enough_square_r;
  logic                             enough_compare_r;
  logic signed  [   DET_NORM_W-1:0] normalized_re_r;
  logic signed  [   DET_NORM_W-1:0] normalized_im_r;
  logic         [   DET_NORM_W-1:0] normalized_p_r;
  logic         [   DET_NORM_W-1:0] normalized_p_delayed_r;
  logic         [     SQUARE_W-1:0] square_re_r;
  logic         [     SQUARE_W-1:0] square_im_r;
  logic         [   DET_NORM_W-1:0] square_p_r;
  logic         [     SQUARE_W-1:0] left_side_r;
  logic         [     SQUARE_W-1:0] right_side_r;
  logic         [     SQUARE_W-1:0] half_side_r;
  logic         [     SQUARE_W-1:0] periodic_side_r;
  logic                             ok_r;
  logic                             periodic_r;
  logic                             dominant_r;
  logic                             valid_r;

  // round a product sum to the per-sample width
  function automatic logic signed [DET_C_W-1:0] round_correlation(logic signed [ACC_W-1:0] value);
    logic signed [ROUND_W-1:0] rounded;
    rounded = ROUND_W'((value + ACC_W'(1 << (DET_SHIFT - 1))) >>> DET_SHIFT);
    if (rounded > ROUND_W'((1 << (DET_C_W - 1)) - 1)) return {1'b0, {(DET_C_W - 1) {1'b1}}};
    if (rounded < -ROUND_W'(1 << (DET_C_W - 1))) return {1'b1, {(DET_C_W - 1) {1'b0}}};
    return DET_C_W'(rounded);
  endfunction

  // clamp a shifted window sum to the normalized width
  function automatic logic signed [DET_NORM_W-1:0] clamp_normalized(
      logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'((1 << (DET_NORM_W - 1)) - 1)) return {1'b0, {(DET_NORM_W - 1) {1'b1}}};
    if (value < -WIDE_W'(1 << (DET_NORM_W - 1))) return {1'b1, {(DET_NORM_W - 1) {1'b0}}};
    return DET_NORM_W'(value);
  endfunction

  // capture the sample
  always_ff @(posedge i_clk) begin
    if (i_in_valid) current_r <= i_in_data;
  end

  // take the search settings of the sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) meta_in_r <= '0;
    else if (i_in_valid) meta_in_r <= i_meta;
  end

  // Share one RAM between the three histories. Samples are at least ten cycles apart, so the
  // reads in cycles 0, 5 and 6 and the writes in cycles 5 and 14 of one sample never meet
  // those of the next. The lag-32 set is used straight from the RAM output in slots 0 to 3.
  always_comb begin
    history_read = 1'b0;
    history_read_address = '0;
    if (i_in_valid) begin
      history_read = 1'b1;
      history_read_address = ADDRESS_W'(DET_WIN) + ADDRESS_W'(set_pointer_r);
    end else if (slot_r[4]) begin
      history_read = 1'b1;
      history_read_address = ADDRESS_W'(window_pointer_r);
    end else if (slot_r[5]) begin
      history_read = 1'b1;
      history_read_address = ADDRESS_W'(window_pointer_r ^ WINDOW_PTR_W'(DET_LAG));
    end
  end

  always_comb begin
    history_write = 1'b0;
    history_write_address = '0;
    history_write_data = '0;
    if (slot_r[4]) begin
      history_write = 1'b1;
      history_write_address = ADDRESS_W'(DET_WIN) + ADDRESS_W'(set_pointer_r);
      history_write_data = current_r;
    end else if (stage_r[3]) begin
      history_write = 1'b1;
      history_write_address = ADDRESS_W'(window_pointer_r);
      history_write_data = HISTORY_W'(window_t'{correlation: correlation_r, power: sum_p_r});
    end
  end

  oui_ram_1r1w #(
      .DEPTH(HISTORY_DEPTH),
      .WIDTH(HISTORY_W)
  ) u_history (
      .i_clk    (i_clk),
      .i_wr_en  (history_write),
      .i_wr_addr(history_write_address),
      .i_wr_data(history_write_data),
      .i_rd_en  (history_read),
      .i_rd_addr(history_read_address),
      .o_rd_data(history_read_data)
  );

  assign window_read = window_t'(history_read_data[$bits(window_t)-1:0]);

  // step the pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_pointer_r    <= '0;
      window_pointer_r <= '0;
    end else begin
      if (slot_r[4]) set_pointer_r <= set_pointer_r + 1'b1;
      if (stage_r[3]) window_pointer_r <= window_pointer_r + 1'b1;
    end
  end

  // Read the histories as zero until they fill, because the window sums start from zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r        <= '0;
      lag_full_r    <= 1'b0;
      window_full_r <= 1'b0;
    end else if (i_in_valid) begin
      if (fill_r != FILL_W'(DET_WIN)) fill_r <= fill_r + 1'b1;
      lag_full_r    <= (fill_r >= FILL_W'(DET_LAG));
      window_full_r <= (fill_r == FILL_W'(DET_WIN));
    end
  end

  assign delayed = lag_full_r ? smp_set_t'(history_read_data) : '0;

  // hold the oldest window term and the power of 32 samples back
  always_ff @(posedge i_clk) begin
    if (slot_r[5]) oldest_r <= window_full_r ? window_read.correlation : '0;
    if (slot_r[6]) power_lag_r <= lag_full_r ? window_read.power : '0;
  end

  // step through eight product slots, correlation first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_r <= '0;
    else slot_r <= {slot_r[SLOT_CHAIN-2:0], i_in_valid};
  end

  always_comb begin
    slot_index = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (slot_r[k]) slot_index = ($clog2(SLOTS))'(k);
    end
  end

  assign mul_valid = |slot_r[SLOTS-1:0];
  assign mul_a_re  = current_r[slot_index[1:0]].re;
  assign mul_a_im  = current_r[slot_index[1:0]].im;
  assign mul_b_re  = slot_index[2] ? current_r[slot_index[1:0]].re : delayed[slot_index[1:0]].re;
  assign mul_b_im  = slot_index[2] ? current_r[slot_index[1:0]].im : delayed[slot_index[1:0]].im;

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
      .o_valid (product_valid),
      .o_p_re  (product_re),
      .o_p_im  (product_im)
  );

  // sum the four antennas of each product kind
  // Reset the sums because a mapped adder need not mask the old sum with the first slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accumulator_re_r <= '0;
      accumulator_im_r <= '0;
    end else if (slot_r[CMUL_LAT]) begin
      accumulator_re_r <= ACC_W'(product_re);
      accumulator_im_r <= ACC_W'(product_im);
    end else if (|slot_r[CMUL_LAT+NUM_ANT-1:CMUL_LAT+1]) begin
      accumulator_re_r <= accumulator_re_r + ACC_W'(product_re);
      accumulator_im_r <= accumulator_im_r + ACC_W'(product_im);
    end
    if (!i_rst_n) begin
      accumulator_p_r <= '0;
    end else if (slot_r[CMUL_LAT+NUM_ANT]) begin
      accumulator_p_r <= ACC_W'(product_re);
    end else if (|slot_r[SLOT_CHAIN-1:CMUL_LAT+NUM_ANT+1]) begin
      accumulator_p_r <= accumulator_p_r + ACC_W'(product_re);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) meta_slot_r <= '0;
    else if (slot_r[SLOTS-1]) meta_slot_r <= meta_in_r;
  end

  // stage the valids after the last product
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_r <= '0;
    else stage_r <= {stage_r[STAGES-2:0], slot_r[SLOT_CHAIN-1]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) meta_r[s] <= '0;
    end else begin
      if (stage_r[0]) meta_r[0] <= meta_slot_r;
      for (int s = 1; s < STAGES; s++) begin
        if (stage_r[s]) meta_r[s] <= meta_r[s-1];
      end
    end
  end

  // round to the per-sample terms
  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      correlation_r.re <= round_correlation(accumulator_re_r);
      correlation_r.im <= round_correlation(accumulator_im_r);
      correlation_r.p  <= DET_P_W'((accumulator_p_r + ACC_W'(1 << (DET_SHIFT - 1))) >>> DET_SHIFT);
    end
  end

  // subtract the oldest term of the window
  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      difference_re_r <= (DET_C_W + 1)'(correlation_r.re) - (DET_C_W + 1)'(oldest_r.re);
      difference_im_r <= (DET_C_W + 1)'(correlation_r.im) - (DET_C_W + 1)'(oldest_r.im);
      difference_p_r  <= $signed({1'b0, correlation_r.p}) - $signed({1'b0, oldest_r.p});
    end
  end

  // update the running sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_re_r <= '0;
      sum_im_r <= '0;
      sum_p_r  <= '0;
    end else if (stage_r[2]) begin
      sum_re_r <= sum_re_r + DET_SUM_W'(difference_re_r);
      sum_im_r <= sum_im_r + DET_SUM_W'(difference_im_r);
      sum_p_r  <= sum_p_r + DET_SUM_W'(difference_p_r);
    end
  end

  // scale both powers to put the top bit of the larger at bit 14, and the correlation with them
  assign both_p = sum_p_r | power_lag_r;

  always_comb begin
    top = '0;
    for (int b = 0; b < DET_SUM_W; b++) begin
      if (both_p[b]) top = TOP_W'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[3]) begin
      sum_p_delayed_r <= power_lag_r;
      shift_right_r <= top >= TOP_W'(NORMALIZED_TOP);
      shift_amount_r <= (top >= TOP_W'(NORMALIZED_TOP)) ? top - TOP_W'(NORMALIZED_TOP) :
                                                           TOP_W'(NORMALIZED_TOP) - top;
    end
  end

  assign wide_re = shift_right_r ? WIDE_W'(sum_re_r) >>> shift_amount_r :
                                   WIDE_W'(sum_re_r) <<< shift_amount_r;
  assign wide_im = shift_right_r ? WIDE_W'(sum_im_r) >>> shift_amount_r :
                                   WIDE_W'(sum_im_r) <<< shift_amount_r;
  assign wide_p  = shift_right_r ? DET_NORM_W'(sum_p_r >> shift_amount_r) :
                                   DET_NORM_W'(sum_p_r << shift_amount_r);
  assign wide_p_delayed = shift_right_r ? DET_NORM_W'(sum_p_delayed_r >> shift_amount_r) :
                                   DET_NORM_W'(sum_p_delayed_r << shift_amount_r);

  always_ff @(posedge i_clk) begin
    if (stage_r[4]) begin
      normalized_p_r <= wide_p;
      normalized_p_delayed_r <= wide_p_delayed;
      normalized_re_r <= clamp_normalized(wide_re);
      normalized_im_r <= clamp_normalized(wide_im);
    end
  end

  // carry the power check to the compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enough_r         <= 1'b0;
      enough_square_r  <= 1'b0;
      enough_compare_r <= 1'b0;
    end else begin
      if (stage_r[4]) begin
        enough_r <= (sum_p_r >= DET_SUM_W'(DET_P_MIN))
                 && (sum_p_delayed_r >= DET_SUM_W'(DET_P_MIN));
      end
      if (stage_r[5]) enough_square_r <= enough_r;
      if (stage_r[6]) enough_compare_r <= enough_square_r;
    end
  end

  // square the correlation, multiply the powers
  always_ff @(posedge i_clk) begin
    if (stage_r[5]) begin
      square_re_r <= SQUARE_W'(normalized_re_r * normalized_re_r);
      square_im_r <= SQUARE_W'(normalized_im_r * normalized_im_r);
      square_p_r <= DET_NORM_W'(
          (SQUARE_W'(normalized_p_r) * SQUARE_W'(normalized_p_delayed_r)) >> DET_NORM_W);
    end
  end

  // form both sides of the compare
  always_ff @(posedge i_clk) begin
    if (stage_r[6]) begin
      left_side_r <= square_re_r + square_im_r;
      right_side_r <= SQUARE_W'(meta_r[5].thr) * SQUARE_W'(square_p_r);
      half_side_r <= SQUARE_W'(square_p_r) << HALF_SHIFT;
      periodic_side_r <= SQUARE_W'(square_p_r) * SQUARE_W'(PERIODIC_THR);
    end
  end

  // compare with the threshold, and with the fixed ones of the restart tests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ok_r       <= 1'b0;
      periodic_r <= 1'b0;
      dominant_r <= 1'b0;
    end else if (stage_r[7]) begin
      ok_r       <= enough_compare_r && (left_side_r > right_side_r);
      periodic_r <= left_side_r > periodic_side_r;
      dominant_r <= left_side_r > half_side_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= stage_r[STAGES-1];
  end

  assign o_valid    = valid_r;
  assign o_meta     = meta_r[STAGES-1];
  assign o_ok       = ok_r;
  assign o_periodic = periodic_r;
  assign o_dominant = dominant_r;
  assign o_c_re     = sum_re_r;
  assign o_c_im     = sum_im_r;
  assign o_p        = sum_p_r;

`ifndef SYNTHESIS
  // one sample in the product slots at a time
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_valid |-> !(|slot_r[SLOTS-2:0]));

  // the history RAM needs ten cycles per sample
  a_history_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid |-> !(|slot_r[SLOT_CHAIN-2:0]));

  // the cmul output lines up with the accumulation slots
  a_product_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      product_valid == (|slot_r[SLOT_CHAIN-1:CMUL_LAT]));

  // the periodicity threshold lies below one half
  a_dominant_periodic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dominant |-> o_periodic);
`endif

endmodule
