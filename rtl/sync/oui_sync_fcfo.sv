// Fine CFO by lag-128 auto-correlation

module oui_sync_fcfo
  import oui_pkg::*;
  import oui_sync_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_rot_valid,
    input  smp_set_t                     i_rot_data,
    input  logic        [ SMP_IDX_W-1:0] i_rot_idx,
    input  logic                         i_start,
    input  logic        [ SMP_IDX_W-1:0] i_p0,
    input  logic                         i_abort,
    output logic                         o_done,
    output logic signed [FINE_SUM_W-1:0] o_sum_re,
    output logic signed [FINE_SUM_W-1:0] o_sum_im
);

  localparam int ADDRESS_W = $clog2(FINE_LAG);
  localparam int ANTENNA_W = $clog2(NUM_ANT);
  localparam int CMUL_LAT = 2;
  localparam int CHAIN = 2 + NUM_ANT + CMUL_LAT;
  localparam int ROUND_W = ACC_W - FINE_SHIFT;

  // sample under work and its lag-128 partner
  smp_set_t                     current_r;
  smp_set_t                     old_r;
  smp_set_t                     ram_read_data;
  logic        [ SMP_IDX_W-1:0] index_r;
  logic        [     CHAIN-1:0] chain_r;
  logic        [ ANTENNA_W-1:0] antenna;

  // products
  logic                         mul_valid;
  logic                         product_valid;
  logic signed [    PROD_W-1:0] product_re;
  logic signed [    PROD_W-1:0] product_im;
  logic signed [     ACC_W-1:0] accumulator_re_r;
  logic signed [     ACC_W-1:0] accumulator_im_r;
  logic signed [  FINE_C_W-1:0] term_re_r;
  logic signed [  FINE_C_W-1:0] term_im_r;
  logic                         term_valid_r;
  logic        [ SMP_IDX_W-1:0] term_relative_r;
  logic        [ SMP_IDX_W-1:0] index_hold_r;

  // window sum
  logic                         active_r;
  logic        [ SMP_IDX_W-1:0] p0_r;
  logic        [ SMP_IDX_W-1:0] term_p0;
  logic signed [FINE_SUM_W-1:0] sum_re_r;
  logic signed [FINE_SUM_W-1:0] sum_im_r;
  logic                         done_r;
  logic                         in_window;

  // round and saturate an antenna sum
  function automatic logic signed [FINE_C_W-1:0] round_term(logic signed [ACC_W-1:0] value);
    logic signed [ROUND_W-1:0] rounded;
    rounded = ROUND_W'((value + ACC_W'(1 << (FINE_SHIFT - 1))) >>> FINE_SHIFT);
    if (rounded > ROUND_W'((1 << (FINE_C_W - 1)) - 1)) return {1'b0, {(FINE_C_W - 1) {1'b1}}};
    if (rounded < -ROUND_W'(1 << (FINE_C_W - 1))) return {1'b1, {(FINE_C_W - 1) {1'b0}}};
    return FINE_C_W'(rounded);
  endfunction

  // write every set, read the one 128 samples back
  oui_ram_1r1w #(
      .DEPTH(FINE_LAG),
      .WIDTH($bits(smp_set_t))
  ) u_history (
      .i_clk    (i_clk),
      .i_wr_en  (i_rot_valid),
      .i_wr_addr(i_rot_idx[ADDRESS_W-1:0]),
      .i_wr_data(i_rot_data),
      .i_rd_en  (i_rot_valid),
      .i_rd_addr(i_rot_idx[ADDRESS_W-1:0]),
      .o_rd_data(ram_read_data)
  );

  always_ff @(posedge i_clk) begin
    if (i_rot_valid) current_r <= i_rot_data;
    if (chain_r[0]) old_r <= ram_read_data;
  end

  // carry the sample index with its term
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r      <= '0;
      index_hold_r <= '0;
    end else begin
      if (i_rot_valid) index_r <= i_rot_idx;
      if (chain_r[1]) index_hold_r <= index_r;
    end
  end

  // step through the antennas
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chain_r <= '0;
    else chain_r <= {chain_r[CHAIN-2:0], i_rot_valid};
  end

  always_comb begin
    antenna = '0;
    for (int a = 0; a < NUM_ANT; a++) begin
      if (chain_r[1+a]) antenna = ANTENNA_W'(a);
    end
  end

  assign mul_valid = |chain_r[NUM_ANT:1];

  oui_cmul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_cmul (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (mul_valid),
      .i_a_re  (current_r[antenna].re),
      .i_a_im  (current_r[antenna].im),
      .i_b_re  (old_r[antenna].re),
      .i_b_im  (old_r[antenna].im),
      .i_conj_b(1'b1),
      .o_valid (product_valid),
      .o_p_re  (product_re),
      .o_p_im  (product_im)
  );

  // sum the antennas
  // Reset the sums because a mapped adder need not mask the old sum with the first antenna.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accumulator_re_r <= '0;
      accumulator_im_r <= '0;
    end else if (chain_r[1+CMUL_LAT]) begin
      accumulator_re_r <= ACC_W'(product_re);
      accumulator_im_r <= ACC_W'(product_im);
    end else if (product_valid) begin
      accumulator_re_r <= accumulator_re_r + ACC_W'(product_re);
      accumulator_im_r <= accumulator_im_r + ACC_W'(product_im);
    end
  end

  // round the sample term
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) term_valid_r <= 1'b0;
    else term_valid_r <= chain_r[CHAIN-1];
  end

  always_ff @(posedge i_clk) begin
    if (chain_r[CHAIN-1]) begin
      term_re_r <= round_term(accumulator_re_r);
      term_im_r <= round_term(accumulator_im_r);
    end
  end

  // Place the term in the packet only as it leaves the chain, and against the new p0 in the
  // start cycle, so that a term already in flight at a start falls outside the window.
  assign term_p0 = i_start ? i_p0 : p0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) term_relative_r <= '0;
    else if (chain_r[CHAIN-1]) term_relative_r <= index_hold_r - term_p0;
  end

  // accumulate over the second long symbol
  assign in_window = (term_relative_r >= SMP_IDX_W'(FINE_FIRST)) &&
                     (term_relative_r <= SMP_IDX_W'(FINE_LAST));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_abort) begin
        active_r <= 1'b0;
      end else if (i_start) begin
        active_r <= 1'b1;
      end else if (active_r && term_valid_r && (term_relative_r == SMP_IDX_W'(FINE_LAST))) begin
        active_r <= 1'b0;
        done_r   <= 1'b1;
      end
    end
  end

  // Reset p0 because every sample is placed against it, long before the first packet sets it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p0_r <= '0;
    else if (i_start) p0_r <= i_p0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_re_r <= '0;
      sum_im_r <= '0;
    end else if (active_r && term_valid_r && in_window) begin
      if (term_relative_r == SMP_IDX_W'(FINE_FIRST)) begin
        sum_re_r <= FINE_SUM_W'(term_re_r);
        sum_im_r <= FINE_SUM_W'(term_im_r);
      end else begin
        sum_re_r <= sum_re_r + FINE_SUM_W'(term_re_r);
        sum_im_r <= sum_im_r + FINE_SUM_W'(term_im_r);
      end
    end
  end

  assign o_done   = done_r;
  assign o_sum_re = sum_re_r;
  assign o_sum_im = sum_im_r;

`ifndef SYNTHESIS
  // one sample in the chain at a time
  a_chain_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rot_valid |-> !(|chain_r[CHAIN-2:0]));

  // the cmul output lines up with the antenna slots
  a_product_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      product_valid == (|chain_r[CHAIN-2:1+CMUL_LAT]));
`endif

endmodule
