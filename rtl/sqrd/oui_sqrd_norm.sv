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
    output side_t                   o_side
);

  localparam int STAGES = 6;
  localparam int SLOT_IDX_W = (MAX_STREAMS > 1) ? $clog2(MAX_STREAMS) : 1;
  localparam int SQ_W = 2 * H_W;
  localparam int SIG_SQ_W = 2 * V_W;

  typedef logic [MAX_STREAMS-1:0][NRM_W-1:0] norm_t;

  logic                                             valid_r      [1:STAGES];
  meta_t                                            meta_r       [1:STAGES];
  logic    [      NSS_W-1:0]                        nss_r        [1:STAGES];
  h_word_t                                          h_r          [1:STAGES];
  logic    [        V_W-1:0]                        sig_r        [1:STAGES];
  logic    [     H_COLS-1:0][NUM_ANT-1:0][  SQ_W:0] ant_r;
  logic    [     H_COLS-1:0][        1:0][SQ_W+1:0] pair_r;
  logic    [     H_COLS-1:0][   SQ_W+2:0]           col_r;
  logic    [   SIG_SQ_W-1:0]                        sig_sq_r;
  logic    [   SIG_SQ_W-1:0]                        sig_sq2_r;
  logic    [   SIG_SQ_W-1:0]                        sig_sq3_r;
  norm_t                                            norm5_r;
  norm_t                                            norm6_r;
  logic    [MAX_STREAMS-1:0]                        done;
  logic    [            1:0][ SLOT_W-1:0]           half_r;
  logic    [            1:0]                        half_done_r;
  logic    [     SLOT_W-1:0]                        pivot;

  // emission of the held tone
  logic                                             emit_r;
  logic    [  ROW_IDX_W-1:0]                        emit_idx_r;
  meta_t                                            emit_meta_r;
  logic    [      NSS_W-1:0]                        emit_nss_r;
  h_word_t                                          emit_h_r;
  logic    [        V_W-1:0]                        emit_sig_r;
  norm_t                                            emit_norm_r;
  logic    [     SLOT_W-1:0]                        emit_pivot_r;
  logic                                             out_valid_r;
  logic    [  ROW_IDX_W-1:0]                        out_idx_r;
  row_t                                             out_row_r;
  side_t                                            out_side_r;

  // carry the tone through the norm
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 1; i <= STAGES; i++) valid_r[i] <= 1'b0;
    end else begin
      valid_r[1] <= i_valid;
      for (int i = 2; i <= STAGES; i++) valid_r[i] <= valid_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[1] <= i_meta;
    nss_r[1]  <= i_nss_m1;
    h_r[1]    <= i_h;
    sig_r[1]  <= i_sigma_v;
    for (int i = 2; i <= STAGES; i++) begin
      meta_r[i] <= meta_r[i-1];
      nss_r[i]  <= nss_r[i-1];
      h_r[i]    <= h_r[i-1];
      sig_r[i]  <= sig_r[i-1];
    end
  end

  // square every entry
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < H_COLS; s++) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        ant_r[s][a] <= (SQ_W + 1)'(SQ_W'(h_r[1][s][a].re * h_r[1][s][a].re)) +
                       (SQ_W + 1)'(SQ_W'(h_r[1][s][a].im * h_r[1][s][a].im));
      end
    end
    sig_sq_r <= SIG_SQ_W'(sig_r[1]) * SIG_SQ_W'(sig_r[1]);
  end

  // add up each column
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < H_COLS; s++) begin
      pair_r[s][0] <= (SQ_W + 2)'(ant_r[s][0]) + (SQ_W + 2)'(ant_r[s][1]);
      pair_r[s][1] <= (SQ_W + 2)'(ant_r[s][2]) + (SQ_W + 2)'(ant_r[s][3]);
    end
    sig_sq2_r <= sig_sq_r;
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < H_COLS; s++)
    col_r[s] <= (SQ_W + 3)'(pair_r[s][0]) + (SQ_W + 3)'(pair_r[s][1]);
    sig_sq3_r <= sig_sq2_r;
  end

  // sixteen times the column norm of H, plus sigma^2 in the active slots
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MAX_STREAMS; s++) begin
      if (s <= int'(nss_r[4])) norm5_r[s] <= (NRM_W'(col_r[s]) << 4) + NRM_W'(sig_sq3_r);
      else norm5_r[s] <= '0;
    end
  end

  // pick the first pivot, the lowest slot on a tie
  always_comb begin
    for (int s = 0; s < MAX_STREAMS; s++) done[s] = (s > int'(nss_r[5]));
  end

  always_ff @(posedge i_clk) begin
    norm6_r <= norm5_r;
    for (int h = 0; h < (MAX_STREAMS + 1) / 2; h++) begin
      if (2 * h + 1 >= MAX_STREAMS || done[2*h+1] ||
          (!done[2*h] && norm5_r[2*h] <= norm5_r[2*h+1])) begin
        half_r[h]      <= SLOT_W'(2 * h);
        half_done_r[h] <= done[2*h];
      end else begin
        half_r[h]      <= SLOT_W'(2 * h + 1);
        half_done_r[h] <= 1'b0;
      end
    end
    if (MAX_STREAMS < 3) begin
      half_r[1]      <= '0;
      half_done_r[1] <= 1'b1;
    end
  end

  assign pivot = (half_done_r[1] ||
                  (!half_done_r[0] && norm6_r[SLOT_IDX_W'(half_r[0])] <= norm6_r[SLOT_IDX_W'(half_r[1])])) ? half_r[0]
                                                                                 : half_r[1];

  // hold the tone while its eight rows leave
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_r     <= 1'b0;
      emit_idx_r <= '0;
    end else if (valid_r[STAGES]) begin
      emit_r     <= 1'b1;
      emit_idx_r <= '0;
    end else if (emit_r) begin
      emit_idx_r <= emit_idx_r + 1'b1;
      if (emit_idx_r == ROW_IDX_W'(ROWS - 1)) emit_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES]) begin
      emit_meta_r  <= meta_r[STAGES];
      emit_nss_r   <= nss_r[STAGES];
      emit_h_r     <= h_r[STAGES];
      emit_sig_r   <= sig_r[STAGES];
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
          out_row_r[s].re <= $signed(emit_sig_r);
        end
      end
    end
    if (emit_r && emit_idx_r == '0) begin
      out_side_r        <= '0;
      out_side_r.meta   <= emit_meta_r;
      out_side_r.nss_m1 <= emit_nss_r;
      out_side_r.norm   <= emit_norm_r;
      out_side_r.pivot  <= emit_pivot_r;
      for (int s = 0; s < MAX_STREAMS; s++) out_side_r.done[s] <= (s > int'(emit_nss_r));
    end
  end

  assign o_valid   = out_valid_r;
  assign o_row_idx = out_idx_r;
  assign o_row     = out_row_r;
  assign o_side    = out_side_r;

`ifndef SYNTHESIS
  // tones arrive on the grid, never while the last one is still leaving
  a_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGES] |-> !emit_r || (emit_idx_r == ROW_IDX_W'(ROWS - 1)));
`endif

endmodule
