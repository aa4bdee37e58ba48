// Tone buffer formal harness

module oui_tbuf_fv
  import oui_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_tone_valid,
    input tone_beat_t             i_tone,
    input logic                   i_release,
    input logic                   i_rd_en,
    input logic       [BIN_W-1:0] i_rd_bin,
    input logic       [BIN_W-1:0] i_bin_sel
);

  logic                      sym_valid;
  sym_desc_t                 sym_desc;
  logic       [   EXP_W-1:0] sym_expo;
  tone_word_t                rd_data;
  logic                      drop;
  bank_hold_t                hold;
  logic                      ram_wr_en;
  logic       [   BIN_W-1:0] ram_wr_addr;
  logic                      armed;
  logic       [   BIN_W-1:0] next_q;
  sym_desc_t                 stream_desc;
  logic       [   EXP_W-1:0] stream_expo;
  logic                      ref_full;
  logic                      ref_empty;
  sym_desc_t                 ref_desc;
  logic       [   EXP_W-1:0] ref_expo;
  logic                      ref_write;
  logic                      ref_drop;
  logic       [   BIN_W-1:0] bin;
  logic                      bin_written;
  logic                      hold_ok;
  logic       [   BIN_W-1:0] next_bin;
  logic                      ref_taken;
  logic                      ref_filling;
  logic       [   BIN_W-1:0] bin_q;
  logic       [         1:0] state;
  sym_desc_t                 held_desc;
  logic       [   EXP_W-1:0] held_expo;

  oui_fft_tbuf dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tone_valid(i_tone_valid),
      .i_tone      (i_tone),
      .o_sym_valid (sym_valid),
      .o_sym_desc  (sym_desc),
      .o_sym_expo  (sym_expo),
      .i_release   (i_release),
      .i_rd_en     (i_rd_en),
      .i_rd_bin    (i_rd_bin),
      .o_rd_data   (rd_data),
      .o_drop      (drop),
      .o_hold      (hold)
  );

  // RAM write port and buffer state seen through the hierarchy
  assign ram_wr_en   = dut.u_tone_ram.i_wr_en;
  assign ram_wr_addr = dut.u_tone_ram.i_wr_addr;
  assign state       = dut.state_r;
  assign held_desc   = dut.desc_r;
  assign held_expo   = dut.exponent_r;

  oui_tbuf_ref u_ref (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tone_valid (i_tone_valid),
      .i_tone       (i_tone),
      .i_release    (i_release),
      .i_bin_sel    (i_bin_sel),
      .i_ram_wr_en  (ram_wr_en),
      .i_ram_wr_addr(ram_wr_addr),
      .o_armed      (armed),
      .o_next_q     (next_q),
      .o_stream_desc(stream_desc),
      .o_stream_expo(stream_expo),
      .o_full       (ref_full),
      .o_empty      (ref_empty),
      .o_taken      (ref_taken),
      .o_desc       (ref_desc),
      .o_expo       (ref_expo),
      .o_write      (ref_write),
      .o_drop       (ref_drop),
      .o_bin        (bin),
      .o_bin_written(bin_written)
  );

  assign next_bin = {<<{next_q}};
  assign bin_q = {<<{bin}};
  assign ref_filling = !ref_empty && !ref_full;
  assign hold_ok = (hold.valid == !ref_empty) &&
                   (ref_empty || ((hold.bank == ref_desc.qr_bank) && (hold.tag == ref_desc.ctx.tag)));

  // start in reset
  m_reset_first :
  assume property (@(posedge i_clk) armed || !i_rst_n);

  // Beats come as whole symbols of FFT_N beats in bit-reversed bin order, one descriptor each.
  m_stream_order :
  assume property (@(posedge i_clk) !(armed && i_tone_valid)
      || ((i_tone.first == (next_q == '0)) && (i_tone.last == (next_q == '1))
      && (i_tone.bin == next_bin)));
  m_stream_desc :
  assume property (@(posedge i_clk) !(armed && i_tone_valid && !i_tone.first)
      || ((i_tone.desc == stream_desc) && (i_tone.expo == stream_expo)));

  // whole symbols in, nothing overwritten
  a_tb_write :
  assert property (@(posedge i_clk) !armed || (ram_wr_en == (i_rst_n && ref_write)));
  a_tb_write_bin :
  assert property (@(posedge i_clk) !(armed && ram_wr_en) || (ram_wr_addr == i_tone.bin));
  a_tb_no_overwrite :
  assert property (@(posedge i_clk) !(armed && ram_wr_en && (ram_wr_addr == bin) && bin_written));

  // handoff, drop and bank flags
  a_tb_sym_valid :
  assert property (@(posedge i_clk) !armed || (sym_valid == ref_full));
  a_tb_sym_desc :
  assert property (@(posedge i_clk) !(armed && ref_full)
      || ((sym_desc == ref_desc) && (sym_expo == ref_expo)));
  a_tb_drop :
  assert property (@(posedge i_clk) !armed || (drop == ref_drop));
  a_tb_bank :
  assert property (@(posedge i_clk) !armed || hold_ok);

  // Keep the buffer state in step with the reference. These lemmas let the proof close by
  // induction, and each is a property of the buffer in its own right.
  a_tb_state :
  assert property (@(posedge i_clk) !armed
      || (((state == 2'd0) == ref_empty) && ((state == 2'd2) == ref_full)));
  a_tb_filling :
  assert property (@(posedge i_clk) !armed || ((state == 2'd1) == (ref_taken && (next_q != '0))));
  a_tb_bin_mark :
  assert property (@(posedge i_clk) !armed
      || (bin_written == (ref_full || (ref_filling && (bin_q < next_q)))));
  a_tb_held_desc :
  assert property (@(posedge i_clk) !(armed && !ref_empty)
      || ((held_desc == ref_desc) && (held_expo == ref_expo)));

  // reachability
  c_tb_full :
  cover property (@(posedge i_clk) armed && sym_valid);
  c_tb_drop_full :
  cover property (@(posedge i_clk) armed && drop && sym_valid);

  logic unused;
  assign unused = ^rd_data;

endmodule
