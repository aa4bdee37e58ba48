// LLR beat and error energy output

module oui_det_out
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_valid,
    input  det_meta_t                                    i_meta,
    input  logic        [   STREAM_W-1:0]                i_stream,
    input  det_sym_t                                     i_symbol,
    input  logic signed [      LLR_W-1:0]                i_llr_re    [BITS_PER_AXIS],
    input  logic signed [      LLR_W-1:0]                i_llr_im    [BITS_PER_AXIS],
    input  logic        [   ERR_SQ_W-1:0]                i_energy,
    output logic                                         o_llr_valid,
    output llr_beat_t                                    o_llr,
    output logic                                         o_err_valid,
    output logic        [MAX_STREAMS-1:0][ERR_OUT_W-1:0] o_err_energy
);

  localparam logic [ERR_ACC_W-1:0] ERROR_OUT_MAX = ERR_ACC_W'({ERR_OUT_W{1'b1}});

  typedef logic [LLR_DATA_W-1:0] beat_data_t;

  logic signed [      LLR_W-1:0]                slot           [LLR_PER_BEAT];
  beat_data_t                                   data;

  // two tones of beats, written by stream and read in stream order
  beat_data_t                                   buffer_data_r  [           2] [MAX_STREAMS];
  logic signed [ TONE_NUM_W-1:0]                buffer_tone_r  [           2];
  logic                                         buffer_last_r  [           2];
  logic                                         write_bank_r;
  logic                                         emit_r;
  logic                                         emit_bank_r;
  logic        [   STREAM_W-1:0]                emit_slot_r;
  logic                                         emit_end;
  logic        [     SLOT_W-1:0]                slot_in;
  logic        [     SLOT_W-1:0]                slot_out;

  // error energy per stream
  logic        [  ERR_ACC_W-1:0]                energy_sum_r   [ MAX_STREAMS];
  logic        [  ERR_ACC_W-1:0]                energy_sum_nxt;

  logic                                         llr_valid_r;
  llr_beat_t                                    llr_r;
  logic                                         error_valid_r;
  logic        [MAX_STREAMS-1:0][ERR_OUT_W-1:0] error_energy_r;

  // the minimum build needs one bit of the stream index
  assign slot_in  = SLOT_W'(i_stream);
  assign slot_out = SLOT_W'(emit_slot_r);

  // place the LLRs of the modulation, zero the rest
  always_comb begin
    for (int i = 0; i < LLR_PER_BEAT; i++) slot[i] = '0;
    case (i_symbol.modu)
      MOD_BPSK: begin
        slot[0] = i_llr_re[0];
      end
      MOD_QPSK: begin
        slot[0] = i_llr_re[0];
        slot[1] = i_llr_im[0];
      end
      MOD_QAM16: begin
        slot[0] = i_llr_re[0];
        slot[1] = i_llr_re[1];
        slot[2] = i_llr_im[0];
        slot[3] = i_llr_im[1];
      end
      default: begin
        for (int b = 0; b < BITS_PER_AXIS; b++) begin
          slot[b]               = i_llr_re[b];
          slot[b+BITS_PER_AXIS] = i_llr_im[b];
        end
      end
    endcase
    for (int i = 0; i < LLR_PER_BEAT; i++) data[LLR_W*i+:LLR_W] = slot[i];
  end

  // write the rows of a tone by stream, the last row (layer 0) closes the tone
  always_ff @(posedge i_clk) begin
    if (i_valid) buffer_data_r[write_bank_r][slot_in] <= data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < 2; b++) begin
        buffer_tone_r[b] <= '0;
        buffer_last_r[b] <= 1'b0;
      end
    end else if (i_valid && (i_meta.row == '0)) begin
      buffer_tone_r[write_bank_r] <= i_meta.tone;
      buffer_last_r[write_bank_r] <= i_meta.last;
    end
  end

  // emit a closed tone in stream order
  assign emit_end = emit_r && (emit_slot_r == i_symbol.nss_m1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_bank_r <= 1'b0;
      emit_r       <= 1'b0;
      emit_bank_r  <= 1'b0;
      emit_slot_r  <= '0;
    end else begin
      if (i_valid && (i_meta.row == '0)) begin
        write_bank_r <= !write_bank_r;
        emit_r       <= 1'b1;
        emit_bank_r  <= write_bank_r;
        emit_slot_r  <= '0;
      end else if (emit_end) begin
        emit_r <= 1'b0;
      end else if (emit_r) begin
        emit_slot_r <= emit_slot_r + STREAM_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) llr_valid_r <= 1'b0;
    else llr_valid_r <= emit_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_r.user <= '0;
      llr_r.last <= 1'b0;
    end else if (emit_r) begin
      llr_r.user.tag    <= i_symbol.tag;
      llr_r.user.hdr    <= i_symbol.hdr;
      llr_r.user.sym    <= i_symbol.idx;
      llr_r.user.tone   <= buffer_tone_r[emit_bank_r];
      llr_r.user.stream <= emit_slot_r;
      llr_r.last        <= buffer_last_r[emit_bank_r] && emit_end;
      llr_r.data        <= buffer_data_r[emit_bank_r][slot_out];
    end
  end

  // accumulate the error energy of each stream over the symbol
  assign energy_sum_nxt = (i_meta.first ? '0 : energy_sum_r[slot_in]) + ERR_ACC_W'(i_energy);

  // Reset the sums because a mapped adder need not mask the old sum with the first mark.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < MAX_STREAMS; s++) energy_sum_r[s] <= '0;
    end else if (i_valid) begin
      energy_sum_r[slot_in] <= energy_sum_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) error_valid_r <= 1'b0;
    else error_valid_r <= emit_end && buffer_last_r[emit_bank_r];
  end

  always_ff @(posedge i_clk) begin
    if (emit_end && buffer_last_r[emit_bank_r]) begin
      for (int s = 0; s < MAX_STREAMS; s++) begin
        if (s > int'(i_symbol.nss_m1)) error_energy_r[s] <= '0;
        else if (energy_sum_r[s] > ERROR_OUT_MAX) error_energy_r[s] <= ERR_OUT_W'(ERROR_OUT_MAX);
        else error_energy_r[s] <= ERR_OUT_W'(energy_sum_r[s]);
      end
    end
  end

  logic unused_symbol;
  assign unused_symbol = ^{i_symbol.bw40, i_symbol.qr_bank, i_symbol.llr_scale,
                           i_symbol.expo_diff, i_symbol.weight_shift, i_symbol.phase,
                           i_symbol.slope, i_meta.lead, i_stream};

  assign o_llr_valid = llr_valid_r;
  assign o_llr = llr_r;
  assign o_err_valid = error_valid_r;
  assign o_err_energy = error_energy_r;

`ifndef SYNTHESIS
  // a tone closes only after the previous one has been sent
  a_emit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (i_meta.row == '0) |-> !emit_r || emit_end);
`endif

endmodule
