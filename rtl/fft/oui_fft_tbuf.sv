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
    BUFFER_EMPTY   = 2'd0,
    BUFFER_FILLING = 2'd1,
    BUFFER_FULL    = 2'd2
  } buffer_state_e;

  buffer_state_e              state_r;
  buffer_state_e              state_nxt;
  sym_desc_t                  desc_r;
  logic          [ EXP_W-1:0] exponent_r;
  logic                       buffered;
  logic                       accept;
  logic                       write_enable;
  logic                       drop_r;
  logic                       symbol_valid_r;
  bank_hold_t                 hold_r;
  bank_hold_t                 hold_nxt;
  logic                       read_pending_r;
  logic          [WORD_W-1:0] ram_read_data;
  tone_word_t                 read_data_r;

  // header and data symbols use the buffer
  assign buffered = (i_tone.desc.kind == SYM_HDR) || (i_tone.desc.kind == SYM_DATA);
  assign accept   = i_tone_valid && i_tone.first && buffered && (state_r == BUFFER_EMPTY);
  assign write_enable    = accept || (i_tone_valid && (state_r == BUFFER_FILLING));

  // advance the buffer state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      BUFFER_EMPTY:   if (accept) state_nxt = BUFFER_FILLING;
      BUFFER_FILLING: if (i_tone_valid && i_tone.last) state_nxt = BUFFER_FULL;
      BUFFER_FULL:    if (i_release) state_nxt = BUFFER_EMPTY;
      default:    state_nxt = BUFFER_EMPTY;
    endcase
  end

  always_comb begin
    hold_nxt.valid = (state_nxt != BUFFER_EMPTY);
    hold_nxt.bank  = accept ? i_tone.desc.qr_bank : desc_r.qr_bank;
    hold_nxt.tag   = accept ? i_tone.desc.ctx.tag : desc_r.ctx.tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= BUFFER_EMPTY;
      drop_r         <= 1'b0;
      symbol_valid_r <= 1'b0;
      hold_r         <= '0;
      read_pending_r <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      drop_r         <= i_tone_valid && i_tone.first && buffered && (state_r != BUFFER_EMPTY);
      symbol_valid_r <= (state_nxt == BUFFER_FULL);
      hold_r         <= hold_nxt;
      read_pending_r <= i_rd_en;
    end
  end

  // Reset the held descriptor, because its bank and tag reach the hold in every idle cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) desc_r <= '0;
    else if (accept) desc_r <= i_tone.desc;
  end

  // hold the accepted symbol's exponent
  always_ff @(posedge i_clk) begin
    if (accept) exponent_r <= i_tone.expo;
  end

  oui_ram_1r1w #(
      .DEPTH(FFT_N),
      .WIDTH(WORD_W)
  ) u_tone_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write_enable && i_rst_n),
      .i_wr_addr(i_tone.bin),
      .i_wr_data(i_tone.data),
      .i_rd_en  (i_rd_en && i_rst_n),
      .i_rd_addr(i_rd_bin),
      .o_rd_data(ram_read_data)
  );

  // register the read word
  always_ff @(posedge i_clk) begin
    if (read_pending_r) read_data_r <= tone_word_t'(ram_read_data);
  end

  assign o_sym_valid = symbol_valid_r;
  assign o_sym_desc  = desc_r;
  assign o_sym_expo  = exponent_r;
  assign o_rd_data   = read_data_r;
  assign o_drop      = drop_r;
  assign o_hold      = hold_r;

`ifndef SYNTHESIS
  // no unread tone is overwritten
  a_tb_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_enable |-> (state_r == BUFFER_FILLING) || ((state_r == BUFFER_EMPTY) && i_tone.first));

  // a symbol starts only on an empty buffer
  a_tb_fill_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tone_valid && i_tone.first) |-> (state_r != BUFFER_FILLING));

  // release comes only for a held symbol
  a_tb_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> (state_r == BUFFER_FULL));

  // a symbol arrives after the detector has started reading the held one
  logic read_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_seen_r <= 1'b0;
    else if (state_nxt != BUFFER_FULL) read_seen_r <= 1'b0;
    else if (i_rd_en) read_seen_r <= 1'b1;
  end

  c_tone_while_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tone_valid && i_tone.first && buffered && (state_r == BUFFER_FULL) && read_seen_r);
`endif

endmodule
