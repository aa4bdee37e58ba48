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
    input  logic                         i_rot_ready,
    input  logic signed [      CS_W-1:0] i_cos,
    input  logic signed [      CS_W-1:0] i_sin,
    // H store
    output logic                         o_rd_en,
    output logic        [USED_IDX_W-1:0] o_rd_tone,
    input  acc_word_t                    i_rd_data,
    output logic                         o_wr_en,
    output logic        [USED_IDX_W-1:0] o_wr_tone,
    output acc_word_t                    o_wr_data,
    // written beat and estimate exponent
    output logic                         o_done_valid,
    output beat_info_t                   o_done_info,
    output logic        [     EXP_W-1:0] o_done_expo,
    output logic                         o_diff_valid,
    output diff_word_t                   o_diff
);

  localparam int CMUL_PRODUCT_W = TONE_W + CS_W + 1;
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
  } ctrl_t;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef wide_t [NUM_ANT-1:0][1:0] wide_ant_t;
  typedef wide_t [H_COLS-1:0][NUM_ANT-1:0][1:0] wide_col_t;

  logic                                          accept;
  logic                                          is_ltf2;
  ctrl_t                                         ctrl_in;
  logic        [  EXP_W-1:0]                     ltf_e1_r;
  logic        [  EXP_W-1:0]                     est_e_r;
  logic        [  EXP_W-1:0]                     new_e;
  logic                                          valid_r      [1:STAGES];
  ctrl_t                                         ctrl_r       [1:STAGES];
  tone_word_t                                    y1_r;
  tone_word_t                                    y2_r;
  acc_word_t                                     acc_r;
  wide_ant_t                                     z3_r;
  wide_col_t                                     old3_r;
  wide_ant_t                                     b4_r;
  wide_col_t                                     old4_r;
  wide_col_t                                     add5_r;
  wide_col_t                                     old5_r;
  wide_ant_t                                     b5_r;
  acc_word_t                                     sum6_r;
  diff_word_t                                    diff6_r;
  logic                                          cm_valid;
  logic        [NUM_ANT-1:0]                     cm_valid_ant;
  logic signed [NUM_ANT-1:0][CMUL_PRODUCT_W-1:0] cm_re;
  logic signed [NUM_ANT-1:0][CMUL_PRODUCT_W-1:0] cm_im;

  // accept a beat when the port is free and a rotation, if needed, is ready
  assign is_ltf2      = !i_beat.info.mtf && (i_beat.info.idx == 2'd1);
  assign accept       = i_beat_valid && i_port_free && (!is_ltf2 || i_rot_ready);
  assign o_beat_ready = i_port_free && (!is_ltf2 || i_rot_ready);
  assign o_rd_en      = accept;
  assign o_rd_tone    = i_beat.info.tone;

  // fix the symbol exponents at its first beat
  always_comb begin
    ctrl_in          = '0;
    ctrl_in.info     = i_beat.info;
    ctrl_in.ltf2     = is_ltf2;
    ctrl_in.keep_old = (i_beat.info.idx != 2'd0);
    new_e            = i_beat.info.expo;
    if (i_beat.info.idx != 2'd0) begin
      if (is_ltf2) begin
        new_e         = (ltf_e1_r > i_beat.info.expo) ? ltf_e1_r : i_beat.info.expo;
        ctrl_in.d_old = new_e - ltf_e1_r;
      end else begin
        new_e         = (est_e_r > i_beat.info.expo) ? est_e_r : i_beat.info.expo;
        ctrl_in.d_old = new_e - est_e_r;
      end
      ctrl_in.d_new = new_e - i_beat.info.expo;
    end
    if (!i_beat.info.first) begin
      new_e         = est_e_r;
      ctrl_in.d_old = ctrl_r[1].d_old;
      ctrl_in.d_new = ctrl_r[1].d_new;
    end
    ctrl_in.expo = new_e;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ltf_e1_r <= '0;
      est_e_r  <= '0;
    end else if (accept && i_beat.info.first) begin
      est_e_r <= new_e;
      if (!i_beat.info.mtf && (i_beat.info.idx == 2'd0)) ltf_e1_r <= i_beat.info.expo;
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
      for (int i = 1; i <= STAGES; i++) ctrl_r[i] <= '0;
    end else begin
      if (accept) ctrl_r[1] <= ctrl_in;
      for (int i = 2; i <= STAGES; i++) ctrl_r[i] <= ctrl_r[i-1];
    end
  end

  // rotate the second long symbol onto the first
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_rot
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
        .o_valid (cm_valid_ant[a]),
        .o_p_re  (cm_re[a]),
        .o_p_im  (cm_im[a])
    );
  end

  assign cm_valid = &cm_valid_ant;

  // stage 1 and 2, beat data and RAM word
  always_ff @(posedge i_clk) begin
    if (accept) y1_r <= i_beat.data;
    if (valid_r[1]) y2_r <= y1_r;
    if (valid_r[1]) acc_r <= i_rd_data;
  end

  // stage 3, round the rotation and align the stored value
  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        if (ctrl_r[2].ltf2) begin
          z3_r[a][0] <= WIDE_W'((cm_re[a] + CMUL_PRODUCT_W'(1 <<< 13)) >>> 14);
          z3_r[a][1] <= WIDE_W'((cm_im[a] + CMUL_PRODUCT_W'(1 <<< 13)) >>> 14);
        end else begin
          z3_r[a][0] <= WIDE_W'(y2_r[a].re);
          z3_r[a][1] <= WIDE_W'(y2_r[a].im);
        end
      end
      for (int s = 0; s < H_COLS; s++) begin
        for (int a = 0; a < NUM_ANT; a++) begin
          old3_r[s][a][0] <= round_shift(WIDE_W'(acc_r[s][a].re), ctrl_r[2].d_old);
          old3_r[s][a][1] <= round_shift(WIDE_W'(acc_r[s][a].im), ctrl_r[2].d_old);
        end
      end
    end
  end

  // stage 4, align the new value
  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        for (int c = 0; c < 2; c++) b4_r[a][c] <= round_shift(z3_r[a][c], ctrl_r[3].d_new);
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
            if (ctrl_r[4].info.mtf) begin
              add5_r[s][a][c] <= COVER_NEG[4*s+int'(ctrl_r[4].info.idx)] ? -b4_r[a][c] : b4_r[a][c];
            end else begin
              add5_r[s][a][c] <= (s == 0) ? b4_r[a][c] : '0;
            end
            old5_r[s][a][c] <= (ctrl_r[4].keep_old && (ctrl_r[4].info.mtf || (s == 0)))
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
        diff6_r[a].re <= DIFF_W'(old5_r[0][a][0] - b5_r[a][0]);
        diff6_r[a].im <= DIFF_W'(old5_r[0][a][1] - b5_r[a][1]);
      end
    end
  end

  assign o_wr_en      = valid_r[STAGES];
  assign o_wr_tone    = ctrl_r[STAGES].info.tone;
  assign o_wr_data    = sum6_r;
  assign o_done_valid = valid_r[STAGES];
  assign o_done_info  = ctrl_r[STAGES].info;
  assign o_done_expo  = ctrl_r[STAGES].expo;
  assign o_diff_valid = valid_r[STAGES] && ctrl_r[STAGES].ltf2;
  assign o_diff       = diff6_r;

`ifndef SYNTHESIS
  // the rotation result lines up with its beat
  a_rot_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[2] == cm_valid);

  // a beat never enters on a busy port
  a_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_port_free);
`endif

endmodule
