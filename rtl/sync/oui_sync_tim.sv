// Fine timing by long training cross-correlation

module oui_sync_tim
  import oui_pkg::*;
  import oui_sync_pkg::*;
  import oui_sync_ltf_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_rot_valid,
    input  smp_set_t                 i_rot_data,
    input  logic     [SMP_IDX_W-1:0] i_rot_idx,
    input  logic                     i_start,
    input  logic     [SMP_IDX_W-1:0] i_start_index,
    input  logic                     i_bw40,
    input  logic                     i_open,
    input  logic     [SMP_IDX_W-1:0] i_open_index,
    input  logic                     i_abort,
    output logic                     o_done,
    output logic                     o_found,
    output logic     [SMP_IDX_W-1:0] o_p0,
    output logic     [SMP_IDX_W-1:0] o_decide_index,
    output logic                     o_early_fail
);

  localparam int SLOTS = 2 * NUM_ANT;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int ANTENNA_W = $clog2(NUM_ANT);
  localparam int SPAN_W = $clog2(TIM_SPAN);
  localparam int REDUCED_W = SMP_W - TIM_SHIFT + 1;
  localparam int MAGNITUDE_W = TIM_SQ_W + 1;
  localparam int ENERGY_SQUARE_W = 2 * TIM_W;
  localparam int TREE_SPAN = 8;
  localparam int TREE_PARTS = TIM_HALF / TREE_SPAN;
  localparam int COMPONENTS = 2 * NUM_ANT;

  typedef enum logic [1:0] {
    SEARCH_IDLE = 2'd0,
    SEARCH_HIT  = 2'd1,
    SEARCH_PEAK = 2'd2
  } search_e;

  typedef struct packed {
    logic                 valid;
    logic [ANTENNA_W-1:0] antenna;
    logic                 half;
  } tag_t;

  typedef struct packed {
    logic                 valid;
    logic [ANTENNA_W-1:0] antenna;
  } antenna_tag_t;

  // reduced history
  tim_set_t                           history_r       [  TIM_TAPS];
  tim_set_t                           new_r;
  tim_set_t                           old_r;
  tim_set_t                           reduced;
  logic         [      SMP_IDX_W-1:0] index_r;
  logic         [      SMP_IDX_W-1:0] index_slot_r;
  logic         [          SLOTS-1:0] slot_r;
  logic         [         SLOT_W-1:0] slot_index;
  logic                               bw40_r;

  // correlator pipeline
  logic signed  [     TIM_TERM_W-1:0] term_re_r       [  TIM_HALF];
  logic signed  [     TIM_TERM_W-1:0] term_im_r       [  TIM_HALF];
  tag_t                               tag_term_r;
  logic signed  [     TIM_HALF_W-1:0] part_re_r       [TREE_PARTS];
  logic signed  [     TIM_HALF_W-1:0] part_im_r       [TREE_PARTS];
  tag_t                               tag_part_r;
  logic signed  [     TIM_HALF_W-1:0] half_re_r;
  logic signed  [     TIM_HALF_W-1:0] half_im_r;
  tag_t                               tag_half_r;
  logic signed  [     TIM_HALF_W-1:0] first_re_r;
  logic signed  [     TIM_HALF_W-1:0] first_im_r;
  logic signed  [        TIM_X_W-1:0] x_re_r;
  logic signed  [        TIM_X_W-1:0] x_im_r;
  antenna_tag_t                       tag_x_r;
  logic         [       TIM_SQ_W-1:0] square_re_r;
  logic         [       TIM_SQ_W-1:0] square_im_r;
  antenna_tag_t                       tag_square_r;
  logic         [    MAGNITUDE_W-1:0] magnitude_r;
  antenna_tag_t                       tag_magnitude_r;
  logic         [        TIM_M_W-1:0] metric_r;
  logic                               metric_done_r;

  // energy
  logic         [       TIM_EN_W-1:0] energy_new_r;
  logic         [       TIM_EN_W-1:0] energy_old_r;
  logic signed  [         TIM_EN_W:0] energy_diff_r;
  logic         [        TIM_E_W-1:0] energy_r;
  logic         [        TIM_M_W-1:0] energy_limit_r;
  logic         [ENERGY_SQUARE_W-1:0] square_new_r    [COMPONENTS];
  logic         [ENERGY_SQUARE_W-1:0] square_old_r    [COMPONENTS];

  // per-sample result
  logic                               out_valid_r;
  logic         [        TIM_M_W-1:0] out_metric_r;
  logic                               out_hit_r;
  logic         [      SMP_IDX_W-1:0] out_index_r;

  // search
  search_e                            search_r;
  logic         [      SMP_IDX_W-1:0] base_r;
  logic                               open_r;
  logic         [      SMP_IDX_W-1:0] open_index_r;
  logic         [      SMP_IDX_W-1:0] since_open;
  logic                               in_window;
  logic         [        TIM_M_W-1:0] best_metric_r;
  logic         [      SMP_IDX_W-1:0] best_index_r;
  logic         [         SPAN_W-1:0] span_r;
  logic                               done_r;
  logic                               found_r;
  logic         [      SMP_IDX_W-1:0] p0_r;
  logic         [      SMP_IDX_W-1:0] decide_r;
  logic         [      SMP_IDX_W-1:0] relative;
  logic                               better;
  logic         [      SMP_IDX_W-1:0] peak_index;
  logic                               first_hit;
  logic                               early_fail_r;

  // round a derotated component to the reduced width
  function automatic logic signed [TIM_W-1:0] reduce(logic signed [SMP_W-1:0] value);
    logic signed [REDUCED_W-1:0] rounded;
    rounded = REDUCED_W'(((SMP_W + 1)'(value) + (SMP_W + 1)'(1 << (TIM_SHIFT - 1))) >>> TIM_SHIFT);
    if (rounded > REDUCED_W'((1 << (TIM_W - 1)) - 1)) return {1'b0, {(TIM_W - 1) {1'b1}}};
    return TIM_W'(rounded);
  endfunction

  // sign-weighted sum, negated where the table bit is set
  function automatic logic signed [TIM_TERM_W-1:0] signed_sum(
      logic signed [TIM_W-1:0] a, logic negate_a, logic signed [TIM_W-1:0] b, logic negate_b);
    logic signed [TIM_TERM_W-1:0] weighted_a;
    logic signed [TIM_TERM_W-1:0] weighted_b;
    weighted_a = negate_a ? -TIM_TERM_W'(a) : TIM_TERM_W'(a);
    weighted_b = negate_b ? -TIM_TERM_W'(b) : TIM_TERM_W'(b);
    return weighted_a + weighted_b;
  endfunction

  // balanced sum of eight terms
  function automatic logic signed [TIM_HALF_W-1:0] tree8(
      logic signed [TIM_TERM_W-1:0] terms[TREE_SPAN]);
    logic signed [TIM_HALF_W-1:0] pair[TREE_SPAN/2];
    for (int k = 0; k < TREE_SPAN / 2; k++) begin
      pair[k] = TIM_HALF_W'(terms[2*k]) + TIM_HALF_W'(terms[2*k+1]);
    end
    return (pair[0] + pair[1]) + (pair[2] + pair[3]);
  endfunction

  // balanced sum of eight squares
  function automatic logic [TIM_EN_W-1:0] sum_squares(
      logic [ENERGY_SQUARE_W-1:0] squares[COMPONENTS]);
    logic [TIM_EN_W-1:0] pair[COMPONENTS/2];
    for (int k = 0; k < COMPONENTS / 2; k++) begin
      pair[k] = TIM_EN_W'(squares[2*k]) + TIM_EN_W'(squares[2*k+1]);
    end
    return (pair[0] + pair[1]) + (pair[2] + pair[3]);
  endfunction

  // reduce the incoming set
  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      reduced[a].re = reduce(i_rot_data[a].re);
      reduced[a].im = reduce(i_rot_data[a].im);
    end
  end

  // shift the history, keep the set leaving the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < TIM_TAPS; k++) history_r[k] <= '0;
      new_r <= '0;
      old_r <= '0;
    end else if (i_rot_valid) begin
      history_r[0] <= reduced;
      for (int k = 1; k < TIM_TAPS; k++) history_r[k] <= history_r[k-1];
      new_r <= reduced;
      old_r <= history_r[TIM_TAPS-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) index_r <= '0;
    else if (i_rot_valid) index_r <= i_rot_idx;
  end

  // step through antenna and half-window slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_r <= '0;
    else slot_r <= {slot_r[SLOTS-2:0], i_rot_valid};
  end

  always_comb begin
    slot_index = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (slot_r[k]) slot_index = SLOT_W'(k);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) index_slot_r <= '0;
    else if (slot_r[SLOTS-1]) index_slot_r <= index_r;
  end

  // weight each tap of the half window by the table signs
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < TIM_HALF; j++) begin
      logic        [$clog2(TIM_TAPS)-1:0] tap;
      logic                               negate_re;
      logic                               negate_im;
      tim_sample_t                        sample;
      tap       = {slot_index[0], 5'(j)};
      negate_re = bw40_r ? LTF40_NEG_RE[tap] : LTF20_NEG_RE[tap];
      negate_im = bw40_r ? LTF40_NEG_IM[tap] : LTF20_NEG_IM[tap];
      sample    = history_r[TIM_TAPS-1-int'(tap)][slot_index[SLOT_W-1:1]];
      term_re_r[j] <= signed_sum(sample.re, negate_re, sample.im, negate_im);
      term_im_r[j] <= signed_sum(sample.im, negate_re, sample.re, !negate_im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tag_term_r <= '0;
    else tag_term_r <= '{valid: |slot_r, antenna: slot_index[SLOT_W-1:1], half: slot_index[0]};
  end

  // add the 32 taps of the half window, eight taps per partial sum
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < TREE_PARTS; g++) begin
      logic signed [TIM_TERM_W-1:0] group_re[TREE_SPAN];
      logic signed [TIM_TERM_W-1:0] group_im[TREE_SPAN];
      for (int k = 0; k < TREE_SPAN; k++) begin
        group_re[k] = term_re_r[g*TREE_SPAN+k];
        group_im[k] = term_im_r[g*TREE_SPAN+k];
      end
      part_re_r[g] <= tree8(group_re);
      part_im_r[g] <= tree8(group_im);
    end
  end

  always_ff @(posedge i_clk) begin
    half_re_r <= (part_re_r[0] + part_re_r[1]) + (part_re_r[2] + part_re_r[3]);
    half_im_r <= (part_im_r[0] + part_im_r[1]) + (part_im_r[2] + part_im_r[3]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_part_r <= '0;
      tag_half_r <= '0;
    end else begin
      tag_part_r <= tag_term_r;
      tag_half_r <= tag_part_r;
    end
  end

  // join the two halves of one antenna
  always_ff @(posedge i_clk) begin
    if (tag_half_r.valid && !tag_half_r.half) begin
      first_re_r <= half_re_r;
      first_im_r <= half_im_r;
    end
    x_re_r <= TIM_X_W'(first_re_r) + TIM_X_W'(half_re_r);
    x_im_r <= TIM_X_W'(first_im_r) + TIM_X_W'(half_im_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tag_x_r <= '0;
    else tag_x_r <= '{valid: tag_half_r.valid && tag_half_r.half, antenna: tag_half_r.antenna};
  end

  // square and add
  always_ff @(posedge i_clk) begin
    square_re_r <= TIM_SQ_W'(x_re_r * x_re_r);
    square_im_r <= TIM_SQ_W'(x_im_r * x_im_r);
  end

  always_ff @(posedge i_clk) begin
    magnitude_r <= MAGNITUDE_W'(square_re_r) + MAGNITUDE_W'(square_im_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_square_r    <= '0;
      tag_magnitude_r <= '0;
    end else begin
      tag_square_r    <= tag_x_r;
      tag_magnitude_r <= tag_square_r;
    end
  end

  // sum over the antennas
  // Reset the metric because a mapped adder need not mask the old metric at antenna 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      metric_r <= '0;
    end else if (tag_magnitude_r.valid) begin
      if (tag_magnitude_r.antenna == '0) metric_r <= TIM_M_W'(magnitude_r);
      else metric_r <= metric_r + TIM_M_W'(magnitude_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) metric_done_r <= 1'b0;
    else
      metric_done_r <= tag_magnitude_r.valid &&
                       (tag_magnitude_r.antenna == ANTENNA_W'(NUM_ANT - 1));
  end

  // square the entering and leaving sets
  always_ff @(posedge i_clk) begin
    if (slot_r[0]) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        square_new_r[2*a]   <= ENERGY_SQUARE_W'(new_r[a].re * new_r[a].re);
        square_new_r[2*a+1] <= ENERGY_SQUARE_W'(new_r[a].im * new_r[a].im);
        square_old_r[2*a]   <= ENERGY_SQUARE_W'(old_r[a].re * old_r[a].re);
        square_old_r[2*a+1] <= ENERGY_SQUARE_W'(old_r[a].im * old_r[a].im);
      end
    end
  end

  // update the window energy
  always_ff @(posedge i_clk) begin
    if (slot_r[1]) begin
      energy_new_r <= sum_squares(square_new_r);
      energy_old_r <= sum_squares(square_old_r);
    end
    if (slot_r[2]) energy_diff_r <= $signed({1'b0, energy_new_r}) - $signed({1'b0, energy_old_r});
    if (slot_r[SLOTS-1]) energy_limit_r <= TIM_M_W'(energy_r) * TIM_M_W'(TIM_THR_MUL);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) energy_r <= '0;
    else if (slot_r[3]) energy_r <= energy_r + TIM_E_W'(energy_diff_r);
  end

  // compare against the scaled energy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= metric_done_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_metric_r <= '0;
      out_hit_r    <= 1'b0;
      out_index_r  <= '0;
    end else if (metric_done_r) begin
      out_metric_r <= metric_r;
      out_hit_r    <= metric_r > energy_limit_r;
      out_index_r  <= index_slot_r;
    end
  end

  // search for the first hit after the plateau, then the peak over the span
  assign relative = out_index_r - base_r;
  assign since_open = out_index_r - open_index_r;
  assign in_window  = open_r && !since_open[SMP_IDX_W-1] && (relative != '0) &&
                      (relative <= SMP_IDX_W'(TIM_SEARCH));
  assign better = out_metric_r > best_metric_r;
  assign peak_index = better ? out_index_r : best_index_r;
  assign first_hit = out_valid_r && (search_r == SEARCH_HIT) && in_window && out_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_abort || i_start) begin
      open_r <= 1'b0;
    end else if (i_open) begin
      open_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_r <= SEARCH_IDLE;
      done_r   <= 1'b0;
      bw40_r   <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_abort) begin
        search_r <= SEARCH_IDLE;
      end else if (i_start) begin
        search_r <= SEARCH_HIT;
        bw40_r   <= i_bw40;
      end else if (out_valid_r) begin
        case (search_r)
          SEARCH_HIT: begin
            if (first_hit) begin
              search_r <= SEARCH_PEAK;
            end else if (relative == SMP_IDX_W'(TIM_SEARCH)) begin
              search_r <= SEARCH_IDLE;
              done_r   <= 1'b1;
            end
          end
          SEARCH_PEAK: begin
            if (span_r == SPAN_W'(TIM_SPAN - 1)) begin
              search_r <= SEARCH_IDLE;
              done_r   <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r        <= '0;
      open_index_r  <= '0;
      best_metric_r <= '0;
      best_index_r  <= '0;
      span_r        <= '0;
      found_r       <= 1'b0;
      p0_r          <= '0;
      decide_r      <= '0;
    end else begin
      if (i_start) begin
        base_r <= i_start_index;
      end
      if (i_open) begin
        open_index_r <= i_open_index;
      end
      if (out_valid_r && (search_r == SEARCH_HIT)) begin
        best_metric_r <= out_metric_r;
        best_index_r  <= out_index_r;
        span_r        <= SPAN_W'(1);
        found_r       <= first_hit;
        decide_r      <= out_index_r;
      end else if (out_valid_r && (search_r == SEARCH_PEAK)) begin
        if (better) begin
          best_metric_r <= out_metric_r;
          best_index_r  <= out_index_r;
        end
        span_r   <= span_r + 1'b1;
        p0_r     <= peak_index + 1'b1;
        decide_r <= out_index_r;
      end
    end
  end

  // flag a first hit too early to give a valid p0, decided before the coarse load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) early_fail_r <= 1'b0;
    else
      early_fail_r <= first_hit && !i_abort && !i_start && (relative <= SMP_IDX_W'(TIM_EARLY_HIT));
  end

  assign o_done         = done_r;
  assign o_found        = found_r;
  assign o_p0           = p0_r;
  assign o_decide_index = decide_r;
  assign o_early_fail   = early_fail_r;

`ifndef SYNTHESIS
  // one sample in the slots at a time
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rot_valid |-> !(|slot_r[SLOTS-2:0]));

  // a start never meets a search in progress
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && !i_abort |-> search_r == SEARCH_IDLE);
`endif

endmodule
