// FFT unit testbench wrapper

module tb_fft_top
  import oui_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // samples
    input  logic                          i_rot_valid,
    input  logic [  $bits(smp_set_t)-1:0] i_rot_data,
    input  logic [         SMP_IDX_W-1:0] i_rot_idx,
    // descriptors
    input  logic                          i_desc_valid,
    output logic                          o_desc_ready,
    input  logic [                   2:0] i_desc_kind,
    input  logic [         SYM_IDX_W-1:0] i_desc_idx,
    input  logic [         SMP_IDX_W-1:0] i_desc_win,
    input  logic [             TAG_W-1:0] i_desc_tag,
    input  logic                          i_desc_bank,
    // tone stream
    output logic                          o_tone_valid,
    output logic [                   2:0] o_tone_kind,
    output logic [         SYM_IDX_W-1:0] o_tone_idx,
    output logic [         SMP_IDX_W-1:0] o_tone_win,
    output logic [             TAG_W-1:0] o_tone_tag,
    output logic                          o_tone_bank,
    output logic [             EXP_W-1:0] o_tone_expo,
    output logic [             BIN_W-1:0] o_tone_bin,
    output logic                          o_tone_first,
    output logic                          o_tone_last,
    output logic [$bits(tone_word_t)-1:0] o_tone_data,
    output logic                          o_flush_valid,
    output logic [         SYM_IDX_W-1:0] o_flush_idx,
    // tone buffer
    output logic                          o_tb_sym_valid,
    output logic [         SYM_IDX_W-1:0] o_tb_sym_idx,
    output logic [             EXP_W-1:0] o_tb_sym_expo,
    input  logic                          i_tb_release,
    input  logic                          i_tb_rd_en,
    input  logic [             BIN_W-1:0] i_tb_rd_bin,
    output logic [$bits(tone_word_t)-1:0] o_tb_rd_data,
    output logic                          o_tb_drop,
    output logic [          QR_BANKS-1:0] o_tb_bank_busy
);

  sym_desc_t  desc;
  bank_hold_t tb_hold;
  tone_beat_t tone;
  sym_desc_t  flush_desc;
  sym_desc_t  tb_sym_desc;
  tone_word_t tb_rd_data;

  // set the fields the FFT does not use to fixed values
  function automatic sym_desc_t fixed_fields(sym_desc_t desc_in);
    sym_desc_t fixed;
    fixed                  = desc_in;
    fixed.ctx.bw40         = 1'b1;
    fixed.ctx.gi_short     = 1'b0;
    fixed.ctx.smooth       = 1'b0;
    fixed.ctx.sigma2_floor = 16'h5a5a;
    fixed.ctx.llr_scale    = 8'hc3;
    fixed.slip             = 2'sb11;
    fixed.nss_m1           = 2'd3;
    fixed.modu             = MOD_QAM64;
    fixed.last             = desc_in.idx[0];
    return fixed;
  endfunction

  // build the descriptor
  always_comb begin
    desc         = '0;
    desc.ctx.tag = i_desc_tag;
    desc.kind    = sym_kind_e'(i_desc_kind);
    desc.idx     = i_desc_idx;
    desc.win     = i_desc_win;
    desc.qr_bank = i_desc_bank;
    desc         = fixed_fields(desc);
  end

  oui_fft u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rot_valid   (i_rot_valid),
      .i_rot_data    (smp_set_t'(i_rot_data)),
      .i_rot_idx     (i_rot_idx),
      .i_desc_valid  (i_desc_valid),
      .o_desc_ready  (o_desc_ready),
      .i_desc        (desc),
      .o_tone_valid  (o_tone_valid),
      .o_tone        (tone),
      .o_flush_valid (o_flush_valid),
      .o_flush_desc  (flush_desc),
      .o_tb_sym_valid(o_tb_sym_valid),
      .o_tb_sym_desc (tb_sym_desc),
      .o_tb_sym_expo (o_tb_sym_expo),
      .i_tb_release  (i_tb_release),
      .i_tb_rd_en    (i_tb_rd_en),
      .i_tb_rd_bin   (i_tb_rd_bin),
      .o_tb_rd_data  (tb_rd_data),
      .o_tb_drop     (o_tb_drop),
      .o_tb_hold     (tb_hold)
  );

  // show the held bank as one bit per bank
  assign o_tb_bank_busy = tb_hold.valid ? QR_BANKS'(1) << tb_hold.bank : '0;

  // flatten the beat, and flag any descriptor field that did not travel unchanged
  assign o_tone_kind  = tone.desc.kind;
  assign o_tone_idx   = tone.desc.idx;
  assign o_tone_win   = tone.desc.win;
  assign o_tone_tag   = tone.desc.ctx.tag;
  assign o_tone_bank  = tone.desc.qr_bank;
  assign o_tone_expo  = tone.expo;
  assign o_tone_bin   = tone.bin;
  assign o_tone_first = tone.first;
  assign o_tone_last  = tone.last;
  assign o_tone_data  = tone.data;
  assign o_flush_idx  = flush_desc.idx;
  assign o_tb_sym_idx = tb_sym_desc.idx;
  assign o_tb_rd_data = tb_rd_data;

  // check that every descriptor comes back with its fixed fields unchanged
  a_tone_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tone_valid |-> (tone.desc == fixed_fields(
      tone.desc
  )));

  a_flush_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flush_valid |-> (flush_desc == fixed_fields(
      flush_desc
  )));

  a_tb_sym_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tb_sym_valid |-> (tb_sym_desc == fixed_fields(
      tb_sym_desc
  )));

endmodule
