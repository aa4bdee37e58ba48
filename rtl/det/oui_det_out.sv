// LLR beat and error energy output

module oui_det_out
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_valid,
    input  det_meta_t                                    i_meta,
    input  det_sym_t                                     i_sym,
    input  logic signed [      LLR_W-1:0]                i_llr_re    [BITS_PER_AXIS],
    input  logic signed [      LLR_W-1:0]                i_llr_im    [BITS_PER_AXIS],
    input  logic        [   ERR_SQ_W-1:0]                i_energy,
    output logic                                         o_llr_valid,
    output llr_beat_t                                    o_llr,
    output logic                                         o_err_valid,
    output logic        [MAX_STREAMS-1:0][ERR_OUT_W-1:0] o_err_energy
);

  localparam logic [ERR_ACC_W-1:0] ERR_OUT_MAX = ERR_ACC_W'({ERR_OUT_W{1'b1}});

  logic signed [      LLR_W-1:0]                slot         [LLR_PER_BEAT];
  logic        [ LLR_DATA_W-1:0]                data;
  logic                                         one_stream;
  logic        [  ERR_ACC_W-1:0]                acc_r;
  logic        [  ERR_ACC_W-1:0]                acc_nxt;

  logic                                         llr_valid_r;
  llr_beat_t                                    llr_r;
  logic                                         err_valid_r;
  logic        [MAX_STREAMS-1:0][ERR_OUT_W-1:0] err_energy_r;

  // place the LLRs of the modulation, zero the rest
  assign one_stream = (i_sym.nss_m1 == '0);

  always_comb begin
    for (int i = 0; i < LLR_PER_BEAT; i++) slot[i] = '0;
    if (one_stream) begin
      case (i_sym.modu)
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
    end
    for (int i = 0; i < LLR_PER_BEAT; i++) data[LLR_W*i+:LLR_W] = slot[i];
  end

  // form the beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) llr_valid_r <= 1'b0;
    else llr_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      llr_r.user.tag    <= i_sym.tag;
      llr_r.user.hdr    <= i_sym.hdr;
      llr_r.user.sym    <= i_sym.idx;
      llr_r.user.tone   <= i_meta.tone;
      llr_r.user.stream <= i_meta.row;
      llr_r.last        <= i_meta.last;
      llr_r.data        <= data;
    end
  end

  // accumulate the error energy of stream 0 over the symbol
  assign acc_nxt = (i_meta.first ? '0 : acc_r) + ERR_ACC_W'(i_energy);

  always_ff @(posedge i_clk) begin
    if (i_valid && one_stream) acc_r <= acc_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) err_valid_r <= 1'b0;
    else err_valid_r <= i_valid && i_meta.last;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_meta.last) begin
      err_energy_r <= '0;
      if (one_stream) begin
        err_energy_r[0] <= (acc_nxt > ERR_OUT_MAX) ? ERR_OUT_W'(ERR_OUT_MAX) : ERR_OUT_W'(acc_nxt);
      end
    end
  end

  logic unused_sym;
  assign unused_sym = ^{i_sym.bw40, i_sym.qr_bank, i_sym.llr_scale, i_sym.expo_diff,
                        i_sym.weight_shift, i_sym.phase, i_sym.slope};

  assign o_llr_valid = llr_valid_r;
  assign o_llr = llr_r;
  assign o_err_valid = err_valid_r;
  assign o_err_energy = err_energy_r;

endmodule
