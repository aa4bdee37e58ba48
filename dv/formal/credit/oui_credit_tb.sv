// Detector credit assertion testbench

module oui_credit_tb
  import oui_pkg::*;
  import oui_det_pkg::*;
;

  localparam int SYMBOLS = 600;
  localparam int OWED_W = CREDIT_W + 1;

  logic                       clk;
  logic                       rst_n;
  logic                       tb_sym_valid;
  sym_desc_t                  tb_sym_desc;
  logic      [     EXP_W-1:0] tb_sym_expo;
  logic                       corr_valid;
  trk_corr_t                  corr;
  logic      [  QR_BANKS-1:0] qr_ready;
  qr_info_t  [  QR_BANKS-1:0] qr_info;
  logic                       credit_ret;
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
  logic                       armed;
  logic      [    OWED_W-1:0] owed;
  logic                       slow_r;
  int                         short_cycles;
  int                         both_cycles;
  int                         entries;

  initial clk = 1'b0;
  always #1 clk = !clk;

  oui_det_ctrl dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tb_sym_valid(tb_sym_valid),
      .i_tb_sym_desc (tb_sym_desc),
      .i_tb_sym_expo (tb_sym_expo),
      .o_tb_release  (tb_release),
      .o_tb_rd_en    (tb_rd_en),
      .o_tb_rd_bin   (tb_rd_bin),
      .i_corr_valid  (corr_valid),
      .i_corr        (corr),
      .o_qr_rd_en    (qr_rd_en),
      .o_qr_rd_bank  (qr_rd_bank),
      .o_qr_rd_tone  (qr_rd_tone),
      .i_qr_ready    (qr_ready),
      .i_qr_info     (qr_info),
      .o_hold        (hold),
      .i_credit_ret  (credit_ret),
      .o_row_valid   (row_valid),
      .o_row_meta    (row_meta),
      .o_symbol      (sym)
  );

  oui_credit_ref u_ref (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enter     (dut.enter),
      .i_nss       (dut.nss),
      .i_credit_ret(credit_ret),
      .o_armed     (armed),
      .o_owed      (owed)
  );

  oui_credit_sva u_sva (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enter     (dut.enter),
      .i_nss       (dut.nss),
      .i_credit    (dut.credit_r),
      .i_credit_ret(credit_ret),
      .i_armed     (armed),
      .i_owed      (owed)
  );

  // Return credit for claimed beats, slowly in some stretches so that the credit runs short.
  always_ff @(posedge clk) begin
    if (!armed) slow_r <= 1'b0;
    else if ($urandom_range(2999) == 0) slow_r <= !slow_r;
    credit_ret <= rst_n && (owed > OWED_W'(credit_ret)) && ($urandom_range(slow_r ? 7 : 1) == 0);
  end

  // count checked events
  always_ff @(posedge clk) begin
    if (!armed) begin
      {short_cycles, both_cycles, entries} <= '0;
    end else if (rst_n) begin
      short_cycles <= short_cycles + int'((dut.state_r == 2'd1) && (dut.row_r == '0)
                                          && (dut.credit_r < CREDIT_W'(dut.nss)));
      both_cycles <= both_cycles + int'(dut.enter && credit_ret);
      entries <= entries + int'(dut.enter);
    end
  end

  // hand one symbol to the detector with its correction and QR bank
  task automatic run_symbol();
    sym_desc_t desc;
    desc = sym_desc_t'({$urandom, $urandom, $urandom});
    desc.kind = ($urandom_range(3) == 0) ? SYM_HDR : SYM_DATA;
    desc.ctx.bw40 = 1'b0;
    corr <= trk_corr_t'({$urandom, $urandom});
    corr.tag <= desc.ctx.tag;
    corr.kind <= desc.kind;
    corr.idx <= desc.idx;
    corr_valid <= 1'b1;
    @(posedge clk);
    corr_valid <= 1'b0;
    qr_info[desc.qr_bank].tag <= desc.ctx.tag;
    qr_info[desc.qr_bank].mtf <= (desc.kind == SYM_DATA);
    qr_info[desc.qr_bank].nss_m1 <= desc.nss_m1;
    qr_ready[desc.qr_bank] <= 1'b1;
    tb_sym_desc <= desc;
    tb_sym_expo <= EXP_W'($urandom);
    tb_sym_valid <= 1'b1;
    do @(posedge clk); while (!tb_release);
    tb_sym_valid <= 1'b0;
    qr_ready <= '0;
    @(posedge clk);
  endtask

  // run symbols with a reset now and then
  initial begin
    void'($urandom(32'd3));
    tb_sym_valid = 1'b0;
    tb_sym_desc = '0;
    tb_sym_expo = '0;
    corr_valid = 1'b0;
    corr = '0;
    qr_ready = '0;
    qr_info = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      if (symbol % 100 == 0) $display("credit: symbol %0d", symbol);
      if ($urandom_range(49) == 0) begin
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
      run_symbol();
    end
    $display(
        "credit: %0d symbols, %0d entries, %0d cycles short of credit, %0d entries with a return",
        SYMBOLS, entries, short_cycles, both_cycles);
    if (entries == 0 || short_cycles == 0 || both_cycles == 0)
      $fatal(1, "credit: stimulus did not reach every checked event");
    $display("credit: PASS");
    $finish;
  end

  logic unused;
  assign unused = ^{tb_rd_en, tb_rd_bin, qr_rd_en, qr_rd_bank, qr_rd_tone, hold, row_valid,
                    row_meta, sym};

endmodule
