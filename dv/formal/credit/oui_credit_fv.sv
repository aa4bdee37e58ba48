// Detector credit formal harness

module oui_credit_fv
  import oui_pkg::*;
  import oui_det_pkg::*;
#(
    localparam int NSS_CNT_W = NSS_W + 1,
    localparam int OWED_W    = CREDIT_W + 1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_tb_sym_valid,
    input sym_desc_t                i_tb_sym_desc,
    input logic      [   EXP_W-1:0] i_tb_sym_expo,
    input logic                     i_corr_valid,
    input trk_corr_t                i_corr,
    input logic      [QR_BANKS-1:0] i_qr_ready,
    input qr_info_t  [QR_BANKS-1:0] i_qr_info,
    input logic                     i_credit_ret
);

  logic                       tb_release;
  logic                       tb_rd_en;
  logic      [     BIN_W-1:0] tb_rd_bin;
  logic                       qr_rd_en;
  logic                       qr_rd_bank;
  logic      [USED_IDX_W-1:0] qr_rd_tone;
  bank_hold_t                 hold;
  logic                       row_valid;
  det_meta_t                  row_meta;
  det_sym_t                   sym;
  logic                       enter;
  logic      [ NSS_CNT_W-1:0] nss;
  logic      [  CREDIT_W-1:0] credit;
  logic                       armed;
  logic      [    OWED_W-1:0] owed;
  logic                       both_r;
  logic      [  CREDIT_W-1:0] both_credit_r;
  logic      [ NSS_CNT_W-1:0] both_nss_r;

  oui_det_ctrl dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tb_sym_valid(i_tb_sym_valid),
      .i_tb_sym_desc (i_tb_sym_desc),
      .i_tb_sym_expo (i_tb_sym_expo),
      .o_tb_release  (tb_release),
      .o_tb_rd_en    (tb_rd_en),
      .o_tb_rd_bin   (tb_rd_bin),
      .i_corr_valid  (i_corr_valid),
      .i_corr        (i_corr),
      .o_qr_rd_en    (qr_rd_en),
      .o_qr_rd_bank  (qr_rd_bank),
      .o_qr_rd_tone  (qr_rd_tone),
      .i_qr_ready    (i_qr_ready),
      .i_qr_info     (i_qr_info),
      .o_hold        (hold),
      .i_credit_ret  (i_credit_ret),
      .o_row_valid   (row_valid),
      .o_row_meta    (row_meta),
      .o_symbol      (sym)
  );

  // credit counter and tone entry seen through the hierarchy
  assign enter  = dut.enter;
  assign nss    = dut.nss;
  assign credit = dut.credit_r;

  oui_credit_ref u_ref (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enter     (enter),
      .i_nss       (nss),
      .i_credit_ret(i_credit_ret),
      .o_armed     (armed),
      .o_owed      (owed)
  );

  // start in reset, and the buffer returns only beats it was sent earlier
  m_reset_first :
  assume property (@(posedge i_clk) armed || !i_rst_n);
  m_return :
  assume property (@(posedge i_clk) !(armed && i_rst_n && i_credit_ret) || (owed != '0));

  // remember a cycle with both an entry and a return
`ifdef FORMAL
  initial both_r = 1'b0;
`endif
  always_ff @(posedge i_clk) begin
    both_r        <= armed && i_rst_n && enter && i_credit_ret;
    both_credit_r <= credit;
    both_nss_r    <= nss;
  end

  // credit counts every beat
  a_credit_sum :
  assert property (@(posedge i_clk) !armed || ((OWED_W'(credit) + owed) == OWED_W'(LLR_BUF_DEPTH)));
  a_credit_max :
  assert property (@(posedge i_clk) !armed || (credit <= CREDIT_W'(LLR_BUF_DEPTH)));
  a_credit_entry :
  assert property (@(posedge i_clk) !(armed && enter) || (credit >= CREDIT_W'(nss)));
  a_credit_both :
  assert property (@(posedge i_clk) !both_r
      || (credit == both_credit_r - CREDIT_W'(both_nss_r) + 1'b1));

  // reachability
  c_credit_both :
  cover property (@(posedge i_clk) both_r);
  c_credit_enter :
  cover property (@(posedge i_clk) armed && enter && (nss == NSS_CNT_W'(MAX_STREAMS)));

  logic unused;
  assign unused = ^{tb_release, tb_rd_en, tb_rd_bin, qr_rd_en, qr_rd_bank, qr_rd_tone, hold,
                    row_valid, row_meta, sym};

endmodule
