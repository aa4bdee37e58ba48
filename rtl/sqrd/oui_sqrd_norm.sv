// Augmented rows and starting norms of the sorted QR

module oui_sqrd_norm
  import oui_pkg::*;
  import oui_sqrd_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // tone in, one every GRID cycles
    input  logic                    i_valid,
    input  meta_t                   i_meta,
    input  logic    [    NSS_W-1:0] i_nss_m1,
    input  h_word_t                 i_h,
    input  logic    [      V_W-1:0] i_sigma_v,
    // rows out, one per cycle
    output logic                    o_valid,
    output logic    [ROW_IDX_W-1:0] o_row_idx,
    output row_t                    o_row,
    output logic    [   SLOT_W-1:0] o_pivot,
    output logic    [side_w(0)-1:0] o_side
);

  localparam int SQUARE_W = 2 * H_W;
  localparam int SIGMA_SQUARE_W = 2 * V_W;

  typedef logic [MAX_STREAMS-1:0][NRM_W-1:0] norm_t;

  localparam int CARRY_W = $bits(meta_t) + NSS_W + $bits(h_word_t) + V_W;

  // the tone, taken in stage 1, 3, 5 and 6
  logic                                                                      valid1;
  meta_t                                                                     meta1;
  logic       [         NSS_W-1:0]                                           nss1;
  h_word_t                                                                   h1;
  logic       [           V_W-1:0]                                           sigma1;
  logic                                                                      valid3;
  meta_t                                                                     meta3;
  logic       [         NSS_W-1:0]                                           nss3;
  h_word_t                                                                   h3;
  logic       [           V_W-1:0]                                           sigma3;
  logic                                                                      valid5;
  meta_t                                                                     meta5;
  logic       [         NSS_W-1:0]                                           nss5;
  h_word_t                                                                   h5;
  logic       [           V_W-1:0]                                           sigma5;
  logic                                                                      valid6;
  meta_t                                                                     meta6;
  logic       [         NSS_W-1:0]                                           nss6;
  h_word_t                                                                   h6;
  logic       [           V_W-1:0]                                           sigma6;
  logic       [        H_COLS-1:0][ NUM_ANT-1:0][         1:0][SQUARE_W-1:0] square_r;
  logic       [        H_COLS-1:0][ NUM_ANT-1:0][  SQUARE_W:0]               antenna_r;
  logic       [        H_COLS-1:0][         1:0][SQUARE_W+1:0]               pair_r;
  logic       [        H_COLS-1:0][SQUARE_W+2:0]                             column_r;
  logic       [SIGMA_SQUARE_W-1:0]                                           sigma_square;
  norm_t                                                                     norm6_r;
  logic       [   MAX_STREAMS-1:0]                                           done;
  logic       [        SLOT_W-1:0]                                           pivot;

  // emission of the held tone
  logic                                                                      emit_r;
  logic       [     ROW_IDX_W-1:0]                                           emit_idx_r;
  meta_t                                                                     emit_meta_r;
  logic       [         NSS_W-1:0]                                           emit_nss_r;
  h_word_t                                                                   emit_h_r;
  logic       [           V_W-1:0]                                           emit_sigma_r;
  norm_t                                                                     emit_norm_r;
  logic       [        SLOT_W-1:0]                                           emit_pivot_r;
  logic                                                                      out_valid_r;
  logic       [     ROW_IDX_W-1:0]                                           out_idx_r;
  row_t                                                                      out_row_r;
  logic       [        SLOT_W-1:0]                                           out_pivot_r;
  tone_side_t                                                                out_tone_r;
  column_t    [   MAX_STREAMS-1:0]                                           out_column_r;

  // carry the tone through the norm
  oui_delay #(
      .WIDTH(CARRY_W),
      .DEPTH(1)
  ) u_stage1_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data ({i_meta, i_nss_m1, i_h, i_sigma_v}),
      .o_valid(valid1),
      .o_data ({meta1, nss1, h1, sigma1})
  );

  oui_delay #(
      .WIDTH(CARRY_W),
      .DEPTH(2)
  ) u_stage3_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid1),
      .i_data ({meta1, nss1, h1, sigma1}),
      .o_valid(valid3),
      .o_data ({meta3, nss3, h3, sigma3})
  );

  oui_delay #(
      .WIDTH(CARRY_W),
      .DEPTH(2)
  ) u_stage5_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid3),
      .i_data ({meta3, nss3, h3, sigma3}),
      .o_valid(valid5),
      .o_data ({meta5, nss5, h5, sigma5})
  );

  oui_delay #(
      .WIDTH(CARRY_W),
      .DEPTH(1)
  ) u_stage6_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid5),
      .i_data ({meta5, nss5, h5, sigma5}),
      .o_valid(valid6),
      .o_data ({meta6, nss6, h6, sigma6})
  );

  // square every entry
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < H_COLS; s++) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        square_r[s][a][0] <= SQUARE_W'(h1[s][a].re * h1[s][a].re);
        square_r[s][a][1] <= SQUARE_W'(h1[s][a].im * h1[s][a].im);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < H_COLS; s++) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        antenna_r[s][a] <= (SQUARE_W + 1)'(square_r[s][a][0]) + (SQUARE_W + 1)'(square_r[s][a][1]);
      end
    end
  end

  // add up each column
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < H_COLS; s++) begin
      pair_r[s][0] <= (SQUARE_W + 2)'(antenna_r[s][0]) + (SQUARE_W + 2)'(antenna_r[s][1]);
      pair_r[s][1] <= (SQUARE_W + 2)'(antenna_r[s][2]) + (SQUARE_W + 2)'(antenna_r[s][3]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < H_COLS; s++)
    column_r[s] <= (SQUARE_W + 3)'(pair_r[s][0]) + (SQUARE_W + 3)'(pair_r[s][1]);
  end

  // square sigma_v in stages 4 and 5
  oui_sqrd_mul #(
      .A_W(V_W),
      .B_W(V_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_sigma_square (
      .i_clk(i_clk),
      .i_a  (sigma3),
      .i_b  (sigma3),
      .o_p  (sigma_square)
  );

  // scale the column norm of H by 16 and add sigma^2 in active slots
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MAX_STREAMS; s++) begin
      if (s <= int'(nss5)) norm6_r[s] <= (NRM_W'(column_r[s]) << 4) + NRM_W'(sigma_square);
      else norm6_r[s] <= '0;
    end
  end

  // pick the first pivot, the lowest slot on a tie
  always_comb begin
    for (int s = 0; s < MAX_STREAMS; s++) done[s] = (s > int'(nss6));
  end

  assign pivot = pick_pivot(norm6_r, done);

  // hold the tone while its eight rows leave
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_r     <= 1'b0;
      emit_idx_r <= '0;
    end else if (valid6) begin
      emit_r     <= 1'b1;
      emit_idx_r <= '0;
    end else if (emit_r) begin
      emit_idx_r <= emit_idx_r + 1'b1;
      if (emit_idx_r == ROW_IDX_W'(ROWS - 1)) emit_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid6) begin
      emit_meta_r  <= meta6;
      emit_nss_r   <= nss6;
      emit_h_r     <= h6;
      emit_sigma_r <= sigma6;
      emit_norm_r  <= norm6_r;
      emit_pivot_r <= pivot;
    end
  end

  // form row r of the augmented matrix
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_idx_r   <= '0;
    end else begin
      out_valid_r <= emit_r;
      out_idx_r   <= emit_idx_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MAX_STREAMS; s++) begin
      out_row_r[s] <= '0;
      if (s <= int'(emit_nss_r)) begin
        if (emit_idx_r < ROW_IDX_W'(NUM_ANT)) begin
          out_row_r[s].re <= V_W'(emit_h_r[s][emit_idx_r[1:0]].re) <<< 2;
          out_row_r[s].im <= V_W'(emit_h_r[s][emit_idx_r[1:0]].im) <<< 2;
        end else if (int'(emit_idx_r[1:0]) == s) begin
          out_row_r[s].re <= $signed(emit_sigma_r);
        end
      end
    end
    if (emit_r && emit_idx_r == '0) begin
      out_pivot_r       <= emit_pivot_r;
      out_tone_r.meta   <= emit_meta_r;
      out_tone_r.nss_m1 <= emit_nss_r;
      for (int s = 0; s < MAX_STREAMS; s++) begin
        out_column_r[s].norm   <= emit_norm_r[s];
        out_column_r[s].done   <= (s > int'(emit_nss_r));
        out_column_r[s].stream <= SLOT_W'(s);
      end
    end
  end

  assign o_valid   = out_valid_r;
  assign o_row_idx = out_idx_r;
  assign o_row     = out_row_r;
  assign o_pivot   = out_pivot_r;
  assign o_side    = {out_column_r, out_tone_r};

`ifndef SYNTHESIS
  // tones arrive on the grid, never while the last one is still leaving
  a_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid6 |-> !emit_r || (emit_idx_r == ROW_IDX_W'(ROWS - 1)));
`endif

endmodule
