// H store read path with scaling and smoothing

module oui_chest_read
  import oui_pkg::*;
  import oui_chest_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // read issued to the H store this cycle
    input  logic                        i_read_valid,
    input  rd_role_e                    i_read_role,
    input  logic      [ USED_IDX_W-1:0] i_read_tone,
    input  logic      [PILOT_IDX_W-1:0] i_read_pilot,
    input  acc_word_t                   i_ram_data,
    // pass settings
    input  logic      [    SHIFT_W-1:0] i_shift,
    input  logic                        i_smooth,
    // results
    output h_word_t                     o_h_data,
    output logic                        o_pilot_valid,
    output logic      [PILOT_IDX_W-1:0] o_pilot_index,
    output h_word_t                     o_pilot_h
);

  localparam int WIDE_W = ACC_W + 1;
  localparam int SUM_W = H_W + 3;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef wide_t [H_COLS-1:0][NUM_ANT-1:0][1:0] wide_word_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef sum_t [H_COLS-1:0][NUM_ANT-1:0][1:0] sum_word_t;

  // read tag carried along with the RAM word
  typedef struct packed {
    rd_role_e               role;
    logic [USED_IDX_W-1:0]  tone;
    logic [PILOT_IDX_W-1:0] pilot;
  } tag_t;

  logic                         valid_r        [0:3];
  tag_t                         tag_r          [0:3];
  acc_word_t                    word0_r;
  wide_word_t                   word1_r;
  h_word_t                      word2_r;
  h_word_t                      center_r;
  h_word_t                      left_r;
  logic       [            1:0] center_delay_r;
  sum_word_t                    side_r;
  h_word_t                      center3_r;
  h_word_t                      out_r;
  logic                         pilot_valid_r;
  logic       [PILOT_IDX_W-1:0] pilot_index_r;
  h_word_t                      pilot_h_r;

  // tag and valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i <= 3; i++) begin
        valid_r[i] <= 1'b0;
        tag_r[i]   <= '0;
      end
    end else begin
      valid_r[0] <= i_read_valid;
      tag_r[0]   <= '{role: i_read_role, tone: i_read_tone, pilot: i_read_pilot};
      for (int i = 1; i <= 3; i++) begin
        valid_r[i] <= valid_r[i-1];
        tag_r[i]   <= tag_r[i-1];
      end
    end
  end

  // register the RAM word
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) word0_r <= i_ram_data;
  end

  // apply the LTF sign
  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      for (int s = 0; s < H_COLS; s++) begin
        for (int a = 0; a < NUM_ANT; a++) begin
          if (LTF_NEG[tag_r[1].tone]) begin
            word1_r[s][a][0] <= -WIDE_W'(word0_r[s][a].re);
            word1_r[s][a][1] <= -WIDE_W'(word0_r[s][a].im);
          end else begin
            word1_r[s][a][0] <= WIDE_W'(word0_r[s][a].re);
            word1_r[s][a][1] <= WIDE_W'(word0_r[s][a].im);
          end
        end
      end
    end
  end

  // divide by the number of symbols and saturate
  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      for (int s = 0; s < H_COLS; s++) begin
        for (int a = 0; a < NUM_ANT; a++) begin
          word2_r[s][a].re <= sat_h((WIDE_W + 1)'(round_shift(word1_r[s][a][0], i_shift)));
          word2_r[s][a].im <= sat_h((WIDE_W + 1)'(round_shift(word1_r[s][a][1], i_shift)));
        end
      end
    end
  end

  // collect the centre and its neighbours
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      center_delay_r <= '0;
    end else begin
      center_delay_r <= {center_delay_r[0], valid_r[3] && (tag_r[3].role == ROLE_CENTER)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[3] && (tag_r[3].role == ROLE_CENTER)) center_r <= word2_r;
    if (valid_r[3] && (tag_r[3].role == ROLE_LEFT)) left_r <= word2_r;
  end

  // smooth, a missing neighbour having been read as the centre
  always_ff @(posedge i_clk) begin
    if (center_delay_r[1]) begin
      for (int s = 0; s < H_COLS; s++) begin
        for (int a = 0; a < NUM_ANT; a++) begin
          if (i_smooth) begin
            side_r[s][a][0] <= SUM_W'(left_r[s][a].re) + SUM_W'(word2_r[s][a].re) + SUM_W'(2);
            side_r[s][a][1] <= SUM_W'(left_r[s][a].im) + SUM_W'(word2_r[s][a].im) + SUM_W'(2);
          end else begin
            side_r[s][a][0] <= (SUM_W'(center_r[s][a].re) <<< 1) + SUM_W'(2);
            side_r[s][a][1] <= (SUM_W'(center_r[s][a].im) <<< 1) + SUM_W'(2);
          end
        end
      end
      center3_r <= center_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < H_COLS; s++) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        out_r[s][a].re <= H_W'((side_r[s][a][0] + (SUM_W'(center3_r[s][a].re) <<< 1)) >>> 2);
        out_r[s][a].im <= H_W'((side_r[s][a][1] + (SUM_W'(center3_r[s][a].im) <<< 1)) >>> 2);
      end
    end
  end

  // pass pilot entries unsmoothed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilot_valid_r <= 1'b0;
      pilot_index_r <= '0;
    end else begin
      pilot_valid_r <= valid_r[3] && (tag_r[3].role == ROLE_PILOT);
      pilot_index_r <= tag_r[3].pilot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[3] && (tag_r[3].role == ROLE_PILOT)) pilot_h_r <= word2_r;
  end

  assign o_h_data      = out_r;
  assign o_pilot_valid = pilot_valid_r;
  assign o_pilot_index = pilot_index_r;
  assign o_pilot_h     = pilot_h_r;

`ifndef SYNTHESIS
  // neighbours follow their centre on consecutive cycles
  a_left_after_center :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_read_valid && (i_read_role == ROLE_LEFT)) |-> $past(
      i_read_valid && (i_read_role == ROLE_CENTER)
  ));
  a_right_after_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_read_valid && (i_read_role == ROLE_RIGHT)) |-> $past(
      i_read_valid && (i_read_role == ROLE_LEFT)
  ));
`endif

endmodule
