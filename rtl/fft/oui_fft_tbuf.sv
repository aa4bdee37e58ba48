// FFT tone buffer

module oui_fft_tbuf
  import oui_pkg::*;
  import oui_fft_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // tone beats
    input  logic                   i_tone_valid,
    input  tone_beat_t             i_tone,
    // symbol handoff
    output logic                   o_sym_valid,
    output sym_desc_t              o_sym_desc,
    output logic       [EXP_W-1:0] o_sym_expo,
    input  logic                   i_release,
    // reads in natural bin order
    input  logic                   i_rd_en,
    input  logic       [BIN_W-1:0] i_rd_bin,
    output tone_word_t             o_rd_data,
    // status
    output logic                   o_drop,
    output bank_hold_t             o_hold
);

  localparam int WORD_W = $bits(tone_word_t);

  typedef enum logic [1:0] {
    TB_EMPTY   = 2'd0,
    TB_FILLING = 2'd1,
    TB_FULL    = 2'd2
  } tb_state_e;

  tb_state_e               state_r;
  tb_state_e               state_nxt;
  sym_desc_t               desc_r;
  logic       [ EXP_W-1:0] expo_r;
  logic                    buffered;
  logic                    accept;
  logic                    wr_en;
  logic                    drop_r;
  logic                    sym_valid_r;
  bank_hold_t              hold_r;
  bank_hold_t              hold_nxt;
  logic                    rd_pend_r;
  logic       [WORD_W-1:0] ram_rd_data;
  tone_word_t              rd_data_r;

  // header and data symbols use the buffer
  assign buffered = (i_tone.desc.kind == SYM_HDR) || (i_tone.desc.kind == SYM_DATA);
  assign accept   = i_tone_valid && i_tone.first && buffered && (state_r == TB_EMPTY);
  assign wr_en    = accept || (i_tone_valid && (state_r == TB_FILLING));

  // advance the buffer state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      TB_EMPTY:   if (accept) state_nxt = TB_FILLING;
      TB_FILLING: if (i_tone_valid && i_tone.last) state_nxt = TB_FULL;
      TB_FULL:    if (i_release) state_nxt = TB_EMPTY;
      default:    state_nxt = TB_EMPTY;
    endcase
  end

  always_comb begin
    hold_nxt.valid = (state_nxt != TB_EMPTY);
    hold_nxt.bank  = accept ? i_tone.desc.qr_bank : desc_r.qr_bank;
    hold_nxt.tag   = accept ? i_tone.desc.ctx.tag : desc_r.ctx.tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= TB_EMPTY;
      drop_r      <= 1'b0;
      sym_valid_r <= 1'b0;
      hold_r      <= '0;
      rd_pend_r   <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      drop_r      <= i_tone_valid && i_tone.first && buffered && (state_r != TB_EMPTY);
      sym_valid_r <= (state_nxt == TB_FULL);
      hold_r      <= hold_nxt;
      rd_pend_r   <= i_rd_en;
    end
  end

  // hold the accepted symbol's descriptor and exponent
  always_ff @(posedge i_clk) begin
    if (accept) begin
      desc_r <= i_tone.desc;
      expo_r <= i_tone.expo;
    end
  end

  oui_ram_1r1w #(
      .DEPTH(FFT_N),
      .WIDTH(WORD_W)
  ) u_tone_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en && i_rst_n),
      .i_wr_addr(i_tone.bin),
      .i_wr_data(i_tone.data),
      .i_rd_en  (i_rd_en && i_rst_n),
      .i_rd_addr(i_rd_bin),
      .o_rd_data(ram_rd_data)
  );

  // register the read word
  always_ff @(posedge i_clk) begin
    if (rd_pend_r) rd_data_r <= tone_word_t'(ram_rd_data);
  end

  assign o_sym_valid = sym_valid_r;
  assign o_sym_desc  = desc_r;
  assign o_sym_expo  = expo_r;
  assign o_rd_data   = rd_data_r;
  assign o_drop      = drop_r;
  assign o_hold      = hold_r;

`ifndef SYNTHESIS
  // no unread tone is overwritten
  a_tb_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_en |-> (state_r == TB_FILLING) || ((state_r == TB_EMPTY) && i_tone.first));

  // a symbol starts only on an empty buffer
  a_tb_fill_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tone_valid && i_tone.first) |-> (state_r != TB_FILLING));

  // release comes only for a held symbol
  a_tb_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> (state_r == TB_FULL));

  // a symbol arrives after the detector has started reading the held one
  logic read_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_seen_r <= 1'b0;
    else if (state_nxt != TB_FULL) read_seen_r <= 1'b0;
    else if (i_rd_en) read_seen_r <= 1'b1;
  end

  c_tone_while_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tone_valid && i_tone.first && buffered && (state_r == TB_FULL) && read_seen_r);
`endif

endmodule
