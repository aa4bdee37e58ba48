// Tone buffer reference state

module oui_tbuf_ref
  import oui_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_tone_valid,
    input  tone_beat_t             i_tone,
    input  logic                   i_release,
    input  logic       [BIN_W-1:0] i_bin_sel,
    input  logic                   i_ram_wr_en,
    input  logic       [BIN_W-1:0] i_ram_wr_addr,
    output logic                   o_armed,
    output logic       [BIN_W-1:0] o_next_q,
    output sym_desc_t              o_stream_desc,
    output logic       [EXP_W-1:0] o_stream_expo,
    output logic                   o_full,
    output logic                   o_empty,
    output logic                   o_taken,
    output sym_desc_t              o_desc,
    output logic       [EXP_W-1:0] o_expo,
    output logic                   o_write,
    output logic                   o_drop,
    output logic       [BIN_W-1:0] o_bin,
    output logic                   o_bin_written
);

  typedef enum logic [1:0] {
    REF_EMPTY,
    REF_FILLING,
    REF_FULL
  } ref_state_e;

  logic                   armed_r;
  ref_state_e             state_r;
  logic       [BIN_W-1:0] q_r;
  logic                   taken_r;
  sym_desc_t              stream_desc_r;
  logic       [EXP_W-1:0] stream_expo_r;
  sym_desc_t              desc_r;
  logic       [EXP_W-1:0] expo_r;
  logic                   drop_r;
  logic       [BIN_W-1:0] bin_r;
  logic                   bin_written_r;
  logic                   buffered;
  logic                   accept;
  logic                   write;

  // Hold every check off until the first reset. The register starts low in formal and in
  // simulation, whatever the power-up state of the design.
  // verilator lint_off MULTIDRIVEN
  initial armed_r = 1'b0;
  always_ff @(posedge i_clk) armed_r <= armed_r || !i_rst_n;
  // verilator lint_on MULTIDRIVEN

  // position in the tone stream and the symbol on it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) q_r <= '0;
    else if (i_tone_valid) q_r <= q_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (i_tone_valid && i_tone.first) begin
      stream_desc_r <= i_tone.desc;
      stream_expo_r <= i_tone.expo;
    end
  end

  // A symbol is taken or dropped at its first beat, and every later beat follows that choice.
  assign buffered = (i_tone.desc.kind == SYM_HDR) || (i_tone.desc.kind == SYM_DATA);
  assign accept = i_tone_valid && i_tone.first && buffered && (state_r == REF_EMPTY);
  assign write = i_tone_valid && (i_tone.first ? accept : taken_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= REF_EMPTY;
      taken_r <= 1'b0;
      drop_r  <= 1'b0;
    end else begin
      if (i_tone_valid && i_tone.first) taken_r <= accept;
      drop_r <= i_tone_valid && i_tone.first && buffered && (state_r != REF_EMPTY);
      if (accept) state_r <= REF_FILLING;
      else if (write && i_tone.last) state_r <= REF_FULL;
      else if (i_release && (state_r == REF_FULL)) state_r <= REF_EMPTY;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      desc_r <= i_tone.desc;
      expo_r <= i_tone.expo;
    end
  end

  // watch one bin, chosen in reset, from its write to the release
  always_ff @(posedge i_clk) begin
    if (!armed_r || !i_rst_n) bin_r <= i_bin_sel;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bin_written_r <= 1'b0;
    else if (i_release && (state_r == REF_FULL)) bin_written_r <= 1'b0;
    else if (i_ram_wr_en && (i_ram_wr_addr == bin_r)) bin_written_r <= 1'b1;
  end

  assign o_armed       = armed_r;
  assign o_next_q      = q_r;
  assign o_stream_desc = stream_desc_r;
  assign o_stream_expo = stream_expo_r;
  assign o_full        = (state_r == REF_FULL);
  assign o_empty       = (state_r == REF_EMPTY);
  assign o_taken       = taken_r;
  assign o_desc        = desc_r;
  assign o_expo        = expo_r;
  assign o_write       = write;
  assign o_drop        = drop_r;
  assign o_bin         = bin_r;
  assign o_bin_written = bin_written_r;

endmodule
