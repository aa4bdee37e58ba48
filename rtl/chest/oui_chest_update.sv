// H store update from training beats

module oui_chest_update
  import oui_pkg::*;
  import oui_chest_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // beats from the queue
    input  logic                         i_beat_valid,
    output logic                         o_beat_ready,
    input  beat_t                        i_beat,
    // arbitration and rotation
    input  logic                         i_port_free,
    input  logic                         i_rotation_ready,
    input  logic signed [      CS_W-1:0] i_cos,
    input  logic signed [      CS_W-1:0] i_sin,
    // H store
    output logic                         o_read_enable,
    output logic        [USED_IDX_W-1:0] o_read_tone,
    input  acc_word_t                    i_read_data,
    output logic                         o_write_enable,
    output logic        [USED_IDX_W-1:0] o_write_tone,
    output acc_word_t                    o_write_data,
    // written beat and estimate exponent
    output logic                         o_done_valid,
    output beat_info_t                   o_done_info,
    output logic        [     EXP_W-1:0] o_done_exponent,
    output logic                         o_difference_valid,
    output diff_word_t                   o_difference
);

  localparam int ROTATION_PRODUCT_W = TONE_W + CS_W + 1;
  localparam int WIDE_W = ACC_W + 1;
  localparam int STAGES = 6;

  // per-beat control carried along the pipeline
  typedef struct packed {
    beat_info_t         info;
    logic               ltf2;
    logic               keep_old;
    logic [SHIFT_W-1:0] d_old;
    logic [SHIFT_W-1:0] d_new;
    logic [EXP_W-1:0]   expo;
  } control_t;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef wide_t [NUM_ANT-1:0][1:0] wide_antenna_t;
  typedef wide_t [H_COLS-1:0][NUM_ANT-1:0][1:0] wide_column_t;

  logic                                                accept;
  logic                                                is_ltf2;
  control_t                                            control_in;
  logic          [  EXP_W-1:0]                         ltf_exponent_r;
  logic          [  EXP_W-1:0]                         estimate_exponent_r;
  logic          [  EXP_W-1:0]                         new_exponent;
  logic                                                valid_r               [1:STAGES];
  control_t                                            control_r             [1:STAGES];
  tone_word_t                                          y1_r;
  tone_word_t                                          y2_r;
  acc_word_t                                           stored_r;
  wide_antenna_t                                       z3_r;
  wide_column_t                                        old3_r;
  wide_antenna_t                                       b4_r;
  wide_column_t                                        old4_r;
  wide_column_t                                        add5_r;
  wide_column_t                                        old5_r;
  wide_antenna_t                                       b5_r;
  acc_word_t                                           sum6_r;
  diff_word_t                                          difference6_r;
  logic                                                rotated_valid;
  logic          [NUM_ANT-1:0]                         rotated_valid_antenna;
  logic signed   [NUM_ANT-1:0][ROTATION_PRODUCT_W-1:0] rotated_re;
  logic signed   [NUM_ANT-1:0][ROTATION_PRODUCT_W-1:0] rotated_im;

  // accept a beat when the port is free and a rotation, if needed, is ready
  assign is_ltf2       = !i_beat.info.mtf && (i_beat.info.idx == 2'd1);
  assign accept        = i_beat_valid && i_port_free && (!is_ltf2 || i_rotation_ready);
  assign o_beat_ready  = i_port_free && (!is_ltf2 || i_rotation_ready);
  assign o_read_enable = accept;
  assign o_read_tone   = i_beat.info.tone;

  // fix the symbol exponents at its first beat
  always_comb begin
    control_in          = '0;
    control_in.info     = i_beat.info;
    control_in.ltf2     = is_ltf2;
    control_in.keep_old = (i_beat.info.idx != 2'd0);
    new_exponent        = i_beat.info.expo;
    if (i_beat.info.idx != 2'd0) begin
      if (is_ltf2) begin
        new_exponent     = (ltf_exponent_r > i_beat.info.expo) ? ltf_exponent_r : i_beat.info.expo;
        control_in.d_old = new_exponent - ltf_exponent_r;
      end else begin
        new_exponent     = (estimate_exponent_r > i_beat.info.expo) ? estimate_exponent_r
                                                                     : i_beat.info.expo;
        control_in.d_old = new_exponent - estimate_exponent_r;
      end
      control_in.d_new = new_exponent - i_beat.info.expo;
    end
    if (!i_beat.info.first) begin
      new_exponent     = estimate_exponent_r;
      control_in.d_old = control_r[1].d_old;
      control_in.d_new = control_r[1].d_new;
    end
    control_in.expo = new_exponent;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ltf_exponent_r <= '0;
      estimate_exponent_r <= '0;
    end else if (accept && i_beat.info.first) begin
      estimate_exponent_r <= new_exponent;
      if (!i_beat.info.mtf && (i_beat.info.idx == 2'd0)) ltf_exponent_r <= i_beat.info.expo;
    end
  end

  // valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 1; i <= STAGES; i++) valid_r[i] <= 1'b0;
    end else begin
      valid_r[1] <= accept;
      for (int i = 2; i <= STAGES; i++) valid_r[i] <= valid_r[i-1];
    end
  end

  // control pipeline, whose first stage keeps the shifts of the last accepted beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 1; i <= STAGES; i++) control_r[i] <= '0;
    end else begin
      if (accept) control_r[1] <= control_in;
      for (int i = 2; i <= STAGES; i++) control_r[i] <= control_r[i-1];
    end
  end

  // rotate the second long symbol onto the first
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_rotate
    oui_cmul #(
        .A_W(TONE_W),
        .B_W(CS_W)
    ) u_cmul (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (accept),
        .i_a_re  (i_beat.data[a].re),
        .i_a_im  (i_beat.data[a].im),
        .i_b_re  (i_cos),
        .i_b_im  (i_sin),
        .i_conj_b(1'b1),
        .o_valid (rotated_valid_antenna[a]),
        .o_p_re  (rotated_re[a]),
        .o_p_im  (rotated_im[a])
    );
  end

  assign rotated_valid = &rotated_valid_antenna;

  // stage 1 and 2, beat data and RAM word
  always_ff @(posedge i_clk) begin
    if (accept) y1_r <= i_beat.data;
    if (valid_r[1]) y2_r <= y1_r;
    if (valid_r[1]) stored_r <= i_read_data;
  end

  // stage 3, round the rotation and align the stored value
  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        if (control_r[2].ltf2) begin
          z3_r[a][0] <= WIDE_W'((rotated_re[a] + ROTATION_PRODUCT_W'(1 <<< 13)) >>> 14);
          z3_r[a][1] <= WIDE_W'((rotated_im[a] + ROTATION_PRODUCT_W'(1 <<< 13)) >>> 14);
        end else begin
          z3_r[a][0] <= WIDE_W'(y2_r[a].re);
          z3_r[a][1] <= WIDE_W'(y2_r[a].im);
        end
      end
      for (int s = 0; s < H_COLS; s++) begin
        for (int a = 0; a < NUM_ANT; a++) begin
          old3_r[s][a][0] <= round_shift(WIDE_W'(stored_r[s][a].re), control_r[2].d_old);
          old3_r[s][a][1] <= round_shift(WIDE_W'(stored_r[s][a].im), control_r[2].d_old);
        end
      end
    end
  end

  // stage 4, align the new value
  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        for (int c = 0; c < 2; c++) b4_r[a][c] <= round_shift(z3_r[a][c], control_r[3].d_new);
      end
      old4_r <= old3_r;
    end
  end

  // stage 5, apply the cover and drop what does not carry over
  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      for (int s = 0; s < H_COLS; s++) begin
        for (int a = 0; a < NUM_ANT; a++) begin
          for (int c = 0; c < 2; c++) begin
            if (control_r[4].info.mtf) begin
              add5_r[s][a][c] <= COVER_NEG[4*s+int'(control_r[4].info.idx)] ? -b4_r[a][c]
                                                                            : b4_r[a][c];
            end else begin
              add5_r[s][a][c] <= (s == 0) ? b4_r[a][c] : '0;
            end
            old5_r[s][a][c] <= (control_r[4].keep_old && (control_r[4].info.mtf || (s == 0)))
                             ? old4_r[s][a][c] : '0;
          end
        end
      end
      b5_r <= b4_r;
    end
  end

  // stage 6, sum and difference
  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      for (int s = 0; s < H_COLS; s++) begin
        for (int a = 0; a < NUM_ANT; a++) begin
          sum6_r[s][a].re <= sat_acc(
              (WIDE_W + 1)'(old5_r[s][a][0]) + (WIDE_W + 1)'(add5_r[s][a][0])
          );
          sum6_r[s][a].im <= sat_acc(
              (WIDE_W + 1)'(old5_r[s][a][1]) + (WIDE_W + 1)'(add5_r[s][a][1])
          );
        end
      end
      for (int a = 0; a < NUM_ANT; a++) begin
        difference6_r[a].re <= DIFF_W'(old5_r[0][a][0] - b5_r[a][0]);
        difference6_r[a].im <= DIFF_W'(old5_r[0][a][1] - b5_r[a][1]);
      end
    end
  end

  assign o_write_enable     = valid_r[STAGES];
  assign o_write_tone       = control_r[STAGES].info.tone;
  assign o_write_data       = sum6_r;
  assign o_done_valid       = valid_r[STAGES];
  assign o_done_info        = control_r[STAGES].info;
  assign o_done_exponent    = control_r[STAGES].expo;
  assign o_difference_valid = valid_r[STAGES] && control_r[STAGES].ltf2;
  assign o_difference       = difference6_r;

`ifndef SYNTHESIS
  // the rotation result lines up with its beat
  a_rotation_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[2] == rotated_valid);

  // a beat never enters on a busy port
  a_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_port_free);
`endif

endmodule
