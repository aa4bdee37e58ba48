// Elastic buffer formal harness

module fv_ctl_llr_buf
  import oui_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_send,
    input logic i_tready
);

  localparam int DEPTH = 3;
  localparam int SEQ_W = 4;
  localparam int CREDIT_COUNT_W = $clog2(DEPTH + 1);

  logic                           started_r = 1'b0;
  logic      [CREDIT_COUNT_W-1:0] credit_r;
  logic      [         SEQ_W-1:0] in_seq_r;
  logic      [         SEQ_W-1:0] out_seq_r;
  logic                           hold_r;
  logic      [    LLR_DATA_W-1:0] hold_data_r;
  logic      [    LLR_USER_W-1:0] hold_user_r;
  logic                           hold_last_r;

  logic                           llr_valid;
  llr_beat_t                      llr;
  logic                           credit_ret;
  logic                           tvalid;
  logic      [    LLR_DATA_W-1:0] tdata;
  logic      [    LLR_USER_W-1:0] tuser;
  logic                           tlast;
  logic                           overflow;
  logic                           pending;
  logic                           take;

  // The detector sends numbered beats and never without credit.
  assign llr_valid = i_rst_n && i_send && (credit_r != '0);
  assign llr.data = LLR_DATA_W'(in_seq_r);
  assign llr.user = LLR_USER_W'(~in_seq_r);
  assign llr.last = in_seq_r[0];
  assign take = tvalid && i_tready;

  oui_ctl_llr_buf #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_llr_valid (llr_valid),
      .i_llr       (llr),
      .o_credit_ret(credit_ret),
      .o_tvalid    (tvalid),
      .i_tready    (i_tready),
      .o_tdata     (tdata),
      .o_tuser     (tuser),
      .o_tlast     (tlast),
      .o_overflow  (overflow),
      .o_pending   (pending)
  );

  // start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // count credit and beats on both sides
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r  <= CREDIT_COUNT_W'(DEPTH);
      in_seq_r  <= '0;
      out_seq_r <= '0;
      hold_r    <= 1'b0;
    end else begin
      credit_r  <= credit_r - CREDIT_COUNT_W'(llr_valid) + CREDIT_COUNT_W'(credit_ret);
      in_seq_r  <= in_seq_r + SEQ_W'(llr_valid);
      out_seq_r <= out_seq_r + SEQ_W'(take);
      hold_r    <= tvalid && !i_tready;
    end
    hold_data_r <= tdata;
    hold_user_r <= tuser;
    hold_last_r <= tlast;
  end

  // check order, stability and credit
  always_comb begin
    if (started_r && i_rst_n) begin
      if (take) assert (tdata[SEQ_W-1:0] == out_seq_r);
      if (take) assert (tuser[SEQ_W-1:0] == ~out_seq_r);
      if (take) assert (tlast == out_seq_r[0]);
      if (hold_r) assert (tvalid && (tdata == hold_data_r) && (tuser == hold_user_r));
      if (hold_r) assert (tlast == hold_last_r);
      assert (!overflow);
      assert (credit_r <= CREDIT_COUNT_W'(DEPTH));
      assert ((SEQ_W'(in_seq_r - out_seq_r)) <= SEQ_W'(DEPTH + 4));
      assert (pending || (in_seq_r == out_seq_r));
    end
  end

endmodule
