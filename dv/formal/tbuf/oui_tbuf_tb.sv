// Tone buffer assertion testbench

module oui_tbuf_tb
  import oui_pkg::*;
;

  localparam int SYMBOLS = 3_000;

  logic                      clk;
  logic                      rst_n;
  logic                      tone_valid;
  tone_beat_t                tone;
  logic                      release_pulse;
  logic                      rd_en;
  logic       [   BIN_W-1:0] rd_bin;
  logic       [   BIN_W-1:0] bin_sel;
  logic                      sym_valid;
  sym_desc_t                 sym_desc;
  logic       [   EXP_W-1:0] sym_expo;
  tone_word_t                rd_data;
  logic                      drop;
  bank_hold_t                hold;
  logic                      armed;
  logic       [   BIN_W-1:0] next_q;
  sym_desc_t                 stream_desc;
  logic       [   EXP_W-1:0] stream_expo;
  logic                      ref_full;
  logic                      ref_empty;
  logic                      ref_taken;
  sym_desc_t                 ref_desc;
  logic       [   EXP_W-1:0] ref_expo;
  logic                      ref_write;
  logic                      ref_drop;
  logic       [   BIN_W-1:0] bin;
  logic                      bin_written;
  tone_word_t                held_r        [FFT_N];
  logic       [   BIN_W-1:0] rd_bin_r      [    2];
  int                        reads;
  int                        drops;
  int                        fills;
  int                        resets;

  initial clk = 1'b0;
  always #1 clk = !clk;

  oui_fft_tbuf dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_tone_valid(tone_valid),
      .i_tone      (tone),
      .o_sym_valid (sym_valid),
      .o_sym_desc  (sym_desc),
      .o_sym_expo  (sym_expo),
      .i_release   (release_pulse),
      .i_rd_en     (rd_en),
      .i_rd_bin    (rd_bin),
      .o_rd_data   (rd_data),
      .o_drop      (drop),
      .o_hold      (hold)
  );

  oui_tbuf_ref u_ref (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_tone_valid (tone_valid),
      .i_tone       (tone),
      .i_release    (release_pulse),
      .i_bin_sel    (bin_sel),
      .i_ram_wr_en  (dut.u_tone_ram.i_wr_en),
      .i_ram_wr_addr(dut.u_tone_ram.i_wr_addr),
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

  oui_tbuf_sva u_sva (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_tone       (tone),
      .i_sym_valid  (sym_valid),
      .i_sym_desc   (sym_desc),
      .i_sym_expo   (sym_expo),
      .i_drop       (drop),
      .i_hold       (hold),
      .i_ram_wr_en  (dut.u_tone_ram.i_wr_en),
      .i_ram_wr_addr(dut.u_tone_ram.i_wr_addr),
      .i_armed      (armed),
      .i_ref_full   (ref_full),
      .i_ref_empty  (ref_empty),
      .i_ref_desc   (ref_desc),
      .i_ref_expo   (ref_expo),
      .i_ref_write  (ref_write),
      .i_ref_drop   (ref_drop),
      .i_bin        (bin),
      .i_bin_written(bin_written)
  );

  // keep the accepted symbol and check reads made while it is held
  always_ff @(posedge clk) begin
    if (ref_write) held_r[tone.bin] <= tone.data;
    rd_bin_r[0] <= rd_bin;
    rd_bin_r[1] <= rd_bin_r[0];
  end

  a_tb_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en && sym_valid |-> ##2 (rd_data == held_r[rd_bin_r[1]]));

  // send one symbol, beat by beat with random gaps
  task automatic send_symbol();
    sym_desc_t desc;
    logic [EXP_W-1:0] expo;
    desc = sym_desc_t'({$urandom, $urandom, $urandom});
    desc.kind = sym_kind_e'($urandom_range(3));
    expo = EXP_W'($urandom);
    for (int q = 0; q < FFT_N; q++) begin
      while ($urandom_range(
          3
      ) != 0) begin
        tone_valid <= 1'b0;
        @(posedge clk);
      end
      tone_valid <= 1'b1;
      tone.desc  <= desc;
      tone.expo  <= expo;
      tone.bin   <= {<<{BIN_W'(q)}};
      tone.first <= (q == 0);
      tone.last  <= (q == FFT_N - 1);
      tone.data  <= tone_word_t'({$urandom, $urandom, $urandom, $urandom});
      @(posedge clk);
    end
  endtask

  // release a held symbol after reading part of it
  always_ff @(posedge clk) begin
    rd_en         <= sym_valid && !release_pulse && ($urandom_range(1) == 0);
    rd_bin        <= BIN_W'($urandom);
    release_pulse <= sym_valid && !release_pulse && ($urandom_range(300) == 0);
  end

  // count checked events
  always_ff @(posedge clk) begin
    if (!armed) begin
      {reads, drops, fills} <= '0;
    end else if (rst_n) begin
      reads <= reads + int'(rd_en && sym_valid);
      drops <= drops + int'(drop);
      fills <= fills + int'(sym_valid && release_pulse);
    end
  end

  // run symbols with a reset now and then
  initial begin
    void'($urandom(32'd5));
    resets = 0;
    tone_valid = 1'b0;
    tone = '0;
    bin_sel = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int sym = 0; sym < SYMBOLS; sym++) begin
      if (sym % 500 == 0) $display("tbuf: symbol %0d", sym);
      if ($urandom_range(99) == 0) begin
        bin_sel <= BIN_W'($urandom);
        rst_n   <= 1'b0;
        resets++;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
      send_symbol();
    end
    $display("tbuf: %0d symbols, %0d resets, %0d releases, %0d drops, %0d reads", SYMBOLS, resets,
             fills, drops, reads);
    if (fills == 0 || drops == 0 || reads == 0 || resets == 0)
      $fatal(1, "tbuf: stimulus did not reach every checked event");
    $display("tbuf: PASS");
    $finish;
  end

  logic unused;
  assign unused = ^{next_q, stream_desc, stream_expo, ref_taken};

endmodule
