// Tone beat register

module oui_tone_beat_register
  import oui_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  tone_beat_t i_beat,
    output logic       o_valid,
    output tone_beat_t o_beat
);

  logic       valid_r;
  tone_beat_t beat_r;

  // register the valid bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= i_valid;
  end

  // Reset every field but the tones. The receiving unit decodes the fields in every cycle and
  // masks them only with the valid bit, which a netlist that starts from X does not always do.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r.desc  <= '0;
      beat_r.expo  <= '0;
      beat_r.bin   <= '0;
      beat_r.first <= 1'b0;
      beat_r.last  <= 1'b0;
    end else if (i_valid) begin
      beat_r <= i_beat;
    end
  end

  assign o_valid = valid_r;
  assign o_beat  = beat_r;

endmodule
