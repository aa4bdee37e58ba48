// Noise variance from the long-symbol difference

module oui_chest_noise
  import oui_pkg::*;
  import oui_chest_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_difference_valid,
    input  diff_word_t                i_difference,
    input  logic                      i_final,
    input  logic                      i_bw40,
    output logic                      o_valid,
    output logic       [SIGMA2_W-1:0] o_sigma2
);

  localparam int SQUARE_W = 2 * DIFF_W;
  localparam int PAIR_W = SQUARE_W + 1;
  localparam int QUAD_W = SQUARE_W + 2;
  localparam int BEAT_W = SQUARE_W + 3;
  localparam int PART_W = 16;
  localparam int PRODUCT_W = PART_W + NORM_W;
  localparam int MIDDLE_W = PRODUCT_W + PART_W + 1;
  localparam int FULL_W = NOISE_W + NORM_W;
  localparam int SUM_STAGES = 5;
  localparam int LOW_W = 16;
  localparam int HIGH_W = DIFF_W - LOW_W;
  localparam int LOW_SQUARE_W = 2 * LOW_W;
  localparam int CROSS_W = HIGH_W + LOW_W + 1;
  localparam int HIGH_SQUARE_W = SQUARE_W - LOW_SQUARE_W;

  logic [          NUM_ANT-1:0][          1:0][        LOW_W-1:0] low;
  logic [          NUM_ANT-1:0][          1:0][       HIGH_W-1:0] high;
  logic [          NUM_ANT-1:0][          1:0][ LOW_SQUARE_W-1:0] low_square_r;
  logic [          NUM_ANT-1:0][          1:0][HIGH_SQUARE_W-1:0] high_square_r;
  logic [          NUM_ANT-1:0][          1:0][      CROSS_W-1:0] cross_r;
  logic [          NUM_ANT-1:0][          1:0][     SQUARE_W-1:0] square_r;
  logic [          NUM_ANT-1:0][   PAIR_W-1:0]                    antenna_r;
  logic [                  1:0][   QUAD_W-1:0]                    half_r;
  logic [           BEAT_W-1:0]                                   beat_r;
  logic [       SUM_STAGES-1:0]                                   valid_r;
  logic [          NOISE_W-1:0]                                   sum_r;
  logic [         SUM_STAGES:0]                                   final_r;
  logic [                  2:0][PRODUCT_W-1:0]                    part_r;
  logic [         MIDDLE_W-1:0]                                   middle_r;
  logic [        PRODUCT_W-1:0]                                   top_r;
  logic [FULL_W-NORM_SHIFT-1:0]                                   full_r;
  logic [                  2:0]                                   normalized_valid_r;
  logic                                                           valid_out_r;
  logic [         SIGMA2_W-1:0]                                   sigma2_r;
  logic [           NORM_W-1:0]                                   normalizer;
  logic [FULL_W-NORM_SHIFT-1:0]                                   scaled;

  // split every component into its unsigned low and signed high part
  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      low[a][0]  = i_difference[a].re[LOW_W-1:0];
      low[a][1]  = i_difference[a].im[LOW_W-1:0];
      high[a][0] = i_difference[a].re[DIFF_W-1:LOW_W];
      high[a][1] = i_difference[a].im[DIFF_W-1:LOW_W];
    end
  end

  // square the parts and form their cross term
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int c = 0; c < 2; c++) begin
        low_square_r[a][c] <= low[a][c] * low[a][c];
        high_square_r[a][c] <= HIGH_SQUARE_W'($signed(high[a][c]) * $signed(high[a][c]));
        cross_r[a][c] <= CROSS_W'($signed(high[a][c]) * $signed({1'b0, low[a][c]}));
      end
    end
  end

  // add the doubled cross term, the low and high squares do not overlap
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int c = 0; c < 2; c++) begin
        square_r[a][c] <= {high_square_r[a][c], low_square_r[a][c]} +
            (SQUARE_W'($signed(cross_r[a][c])) << (LOW_W + 1));
      end
    end
  end

  // add them up over the beat
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++)
    antenna_r[a] <= PAIR_W'(square_r[a][0]) + PAIR_W'(square_r[a][1]);
    for (int h = 0; h < 2; h++) half_r[h] <= QUAD_W'(antenna_r[2*h]) + QUAD_W'(antenna_r[2*h+1]);
    beat_r <= BEAT_W'(half_r[0]) + BEAT_W'(half_r[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      final_r <= '0;
      sum_r   <= '0;
    end else begin
      valid_r <= {valid_r[SUM_STAGES-2:0], i_difference_valid};
      final_r <= {final_r[SUM_STAGES-1:0], i_final};
      if (i_clear) sum_r <= '0;
      else if (valid_r[SUM_STAGES-1]) sum_r <= sum_r + NOISE_W'(beat_r);
    end
  end

  // Normalize by a constant in three partial products. The rounding bit sits below the
  // shifted top product, so it is merged into that operand.
  assign normalizer = i_bw40 ? NORM_40 : NORM_20;

  always_ff @(posedge i_clk) begin
    if (final_r[SUM_STAGES]) begin
      for (int p = 0; p < 3; p++) begin
        part_r[p] <= PRODUCT_W'(PART_W'(sum_r >> (PART_W * p))) * PRODUCT_W'(normalizer);
      end
    end
    middle_r <= MIDDLE_W'(part_r[0]) + (MIDDLE_W'(part_r[1]) << PART_W);
    top_r <= part_r[2];
    full_r <= (FULL_W - NORM_SHIFT)'((FULL_W'(middle_r) + ((FULL_W'(top_r) << (2 * PART_W)) |
                                                       FULL_W'(1 << (NORM_SHIFT - 1)))) >> NORM_SHIFT);
  end

  assign scaled = full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      normalized_valid_r <= '0;
      valid_out_r        <= 1'b0;
      sigma2_r           <= '0;
    end else begin
      normalized_valid_r <= {normalized_valid_r[1:0], final_r[SUM_STAGES]};
      valid_out_r <= normalized_valid_r[2];
      if (normalized_valid_r[2]) begin
        sigma2_r <= (scaled > (FULL_W - NORM_SHIFT)'({SIGMA2_W{1'b1}})) ? {SIGMA2_W{1'b1}}
                                                                         : SIGMA2_W'(scaled);
      end
    end
  end

  assign o_valid  = valid_out_r;
  assign o_sigma2 = sigma2_r;

`ifndef SYNTHESIS
  // the sum is final before it is normalized
  a_final_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      final_r[SUM_STAGES] |-> (valid_r == '0) && !i_difference_valid);
`endif

endmodule
