// FFT unit

module oui_fft
  import oui_pkg::*;
  import oui_fft_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // derotated samples
    input  logic                       i_rot_valid,
    input  smp_set_t                   i_rot_data,
    input  logic       [SMP_IDX_W-1:0] i_rot_idx,
    // window descriptors
    input  logic                       i_desc_valid,
    output logic                       o_desc_ready,
    input  sym_desc_t                  i_desc,
    // tone stream
    output logic                       o_tone_valid,
    output tone_beat_t                 o_tone,
    output logic                       o_flush_valid,
    output sym_desc_t                  o_flush_desc,
    // tone buffer
    output logic                       o_tb_sym_valid,
    output sym_desc_t                  o_tb_sym_desc,
    output logic       [    EXP_W-1:0] o_tb_sym_expo,
    input  logic                       i_tb_release,
    input  logic                       i_tb_rd_en,
    input  logic       [    BIN_W-1:0] i_tb_rd_bin,
    output tone_word_t                 o_tb_rd_data,
    output logic                       o_tb_drop,
    output bank_hold_t                 o_tb_hold
);

  // pipeline input
  logic                         push_valid;
  logic                         push_real;
  logic                         push_last;
  smp_t                         push_data;
  logic                         flush_valid;
  sym_desc_t                    flush_desc;

  // exponent
  logic                         exponent_valid;
  logic        [     EXP_W-1:0] exponent;

  // butterfly and twiddle outputs
  logic                         level1_valid;
  logic                         level2_valid;
  logic                         twiddle2_valid;
  logic                         level3_valid;
  logic                         level4_valid;
  logic                         twiddle4_valid;
  logic                         level5_valid;
  logic                         level6_valid;
  logic                         twiddle6_valid;
  logic                         level7_valid;
  logic signed [level_w(1)-1:0] level1_re;
  logic signed [level_w(1)-1:0] level1_im;
  logic signed [level_w(2)-1:0] level2_re;
  logic signed [level_w(2)-1:0] level2_im;
  logic signed [level_w(2)-1:0] twiddle2_re;
  logic signed [level_w(2)-1:0] twiddle2_im;
  logic signed [level_w(3)-1:0] level3_re;
  logic signed [level_w(3)-1:0] level3_im;
  logic signed [level_w(4)-1:0] level4_re;
  logic signed [level_w(4)-1:0] level4_im;
  logic signed [level_w(4)-1:0] twiddle4_re;
  logic signed [level_w(4)-1:0] twiddle4_im;
  logic signed [level_w(5)-1:0] level5_re;
  logic signed [level_w(5)-1:0] level5_im;
  logic signed [level_w(6)-1:0] level6_re;
  logic signed [level_w(6)-1:0] level6_im;
  logic signed [level_w(6)-1:0] twiddle6_re;
  logic signed [level_w(6)-1:0] twiddle6_im;
  logic signed [level_w(7)-1:0] level7_re;
  logic signed [level_w(7)-1:0] level7_im;

  oui_fft_in u_in (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rot_valid  (i_rot_valid),
      .i_rot_data   (i_rot_data),
      .i_rot_idx    (i_rot_idx),
      .i_desc_valid (i_desc_valid),
      .o_desc_ready (o_desc_ready),
      .i_desc       (i_desc),
      .o_push_valid (push_valid),
      .o_push_real  (push_real),
      .o_push_last  (push_last),
      .o_push_data  (push_data),
      .o_flush_valid(flush_valid),
      .o_flush_desc (flush_desc)
  );

  oui_fft_expo u_exponent (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push_valid    (push_valid),
      .i_push_real     (push_real),
      .i_push_last     (push_last),
      .i_push_data     (push_data),
      .o_exponent_valid(exponent_valid),
      .o_exponent      (exponent)
  );

  oui_fft_bf_ram u_butterfly1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push_valid),
      .i_re   (push_data.re),
      .i_im   (push_data.im),
      .o_valid(level1_valid),
      .o_re   (level1_re),
      .o_im   (level1_im)
  );

  oui_fft_bf #(
      .STAGE(2)
  ) u_butterfly2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(level1_valid),
      .i_re   (level1_re),
      .i_im   (level1_im),
      .o_valid(level2_valid),
      .o_re   (level2_re),
      .o_im   (level2_im)
  );

  oui_fft_twiddle #(
      .STAGE(2)
  ) u_twiddle2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(level2_valid),
      .i_re   (level2_re),
      .i_im   (level2_im),
      .o_valid(twiddle2_valid),
      .o_re   (twiddle2_re),
      .o_im   (twiddle2_im)
  );

  oui_fft_bf #(
      .STAGE(3)
  ) u_butterfly3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(twiddle2_valid),
      .i_re   (twiddle2_re),
      .i_im   (twiddle2_im),
      .o_valid(level3_valid),
      .o_re   (level3_re),
      .o_im   (level3_im)
  );

  oui_fft_bf #(
      .STAGE(4)
  ) u_butterfly4 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(level3_valid),
      .i_re   (level3_re),
      .i_im   (level3_im),
      .o_valid(level4_valid),
      .o_re   (level4_re),
      .o_im   (level4_im)
  );

  oui_fft_twiddle #(
      .STAGE(4)
  ) u_twiddle4 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(level4_valid),
      .i_re   (level4_re),
      .i_im   (level4_im),
      .o_valid(twiddle4_valid),
      .o_re   (twiddle4_re),
      .o_im   (twiddle4_im)
  );

  oui_fft_bf #(
      .STAGE(5)
  ) u_butterfly5 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(twiddle4_valid),
      .i_re   (twiddle4_re),
      .i_im   (twiddle4_im),
      .o_valid(level5_valid),
      .o_re   (level5_re),
      .o_im   (level5_im)
  );

  oui_fft_bf #(
      .STAGE(6)
  ) u_butterfly6 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(level5_valid),
      .i_re   (level5_re),
      .i_im   (level5_im),
      .o_valid(level6_valid),
      .o_re   (level6_re),
      .o_im   (level6_im)
  );

  oui_fft_twiddle #(
      .STAGE(6)
  ) u_twiddle6 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(level6_valid),
      .i_re   (level6_re),
      .i_im   (level6_im),
      .o_valid(twiddle6_valid),
      .o_re   (twiddle6_re),
      .o_im   (twiddle6_im)
  );

  oui_fft_bf #(
      .STAGE(7)
  ) u_butterfly7 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(twiddle6_valid),
      .i_re   (twiddle6_re),
      .i_im   (twiddle6_im),
      .o_valid(level7_valid),
      .o_re   (level7_re),
      .o_im   (level7_im)
  );

  oui_fft_out u_out (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (level7_valid),
      .i_re            (level7_re),
      .i_im            (level7_im),
      .i_exponent_valid(exponent_valid),
      .i_exponent      (exponent),
      .i_flush_valid   (flush_valid),
      .i_flush_desc    (flush_desc),
      .o_tone_valid    (o_tone_valid),
      .o_tone          (o_tone)
  );

  oui_fft_tbuf u_tone_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tone_valid(o_tone_valid),
      .i_tone      (o_tone),
      .o_sym_valid (o_tb_sym_valid),
      .o_sym_desc  (o_tb_sym_desc),
      .o_sym_expo  (o_tb_sym_expo),
      .i_release   (i_tb_release),
      .i_rd_en     (i_tb_rd_en),
      .i_rd_bin    (i_tb_rd_bin),
      .o_rd_data   (o_tb_rd_data),
      .o_drop      (o_tb_drop),
      .o_hold      (o_tb_hold)
  );

  assign o_flush_valid = flush_valid;
  assign o_flush_desc  = flush_desc;

endmodule
