// Tone buffer concurrent assertions

module oui_tbuf_sva
  import oui_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input tone_beat_t                i_tone,
    input logic                      i_sym_valid,
    input sym_desc_t                 i_sym_desc,
    input logic       [   EXP_W-1:0] i_sym_expo,
    input logic                      i_drop,
    input bank_hold_t                i_hold,
    input logic                      i_ram_wr_en,
    input logic       [   BIN_W-1:0] i_ram_wr_addr,
    input logic                      i_armed,
    input logic                      i_ref_full,
    input logic                      i_ref_empty,
    input sym_desc_t                 i_ref_desc,
    input logic       [   EXP_W-1:0] i_ref_expo,
    input logic                      i_ref_write,
    input logic                      i_ref_drop,
    input logic       [   BIN_W-1:0] i_bin,
    input logic                      i_bin_written
);

  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_armed);

  // whole symbols in, nothing overwritten
  a_tb_write :
  assert property (i_ram_wr_en == (i_rst_n && i_ref_write));
  a_tb_write_bin :
  assert property (i_ram_wr_en |-> (i_ram_wr_addr == i_tone.bin));
  a_tb_no_overwrite :
  assert property (i_ram_wr_en && (i_ram_wr_addr == i_bin) |-> !i_bin_written);

  // handoff, drop and bank flags
  a_tb_sym_valid :
  assert property (i_sym_valid == i_ref_full);
  a_tb_sym_desc :
  assert property (i_ref_full |-> (i_sym_desc == i_ref_desc) && (i_sym_expo == i_ref_expo));
  a_tb_drop :
  assert property (i_drop == i_ref_drop);
  a_tb_bank :
  assert property ((i_hold.valid == !i_ref_empty) && (i_ref_empty ||
      ((i_hold.bank == i_ref_desc.qr_bank) && (i_hold.tag == i_ref_desc.ctx.tag))));

endmodule
