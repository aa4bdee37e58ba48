// NCO and derotator

module oui_cfo
  import oui_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_in_valid,
    input  smp_set_t                    i_in_data,
    input  logic        [SMP_IDX_W-1:0] i_in_idx,
    input  logic                        i_nco_clear,
    input  logic                        i_nco_load,
    input  logic                        i_nco_fine,
    input  logic signed [    NCO_W-1:0] i_nco_freq,
    input  logic                        i_trim_valid,
    input  logic signed [    NCO_W-1:0] i_trim_freq,
    input  logic        [SMP_IDX_W-1:0] i_trim_idx,
    output logic                        o_rot_valid,
    output smp_set_t                    o_rot_data,
    output logic        [SMP_IDX_W-1:0] o_rot_idx
);

  localparam int TRIG_W = 16;
  localparam int TRIG_LATENCY = 4;
  localparam int SLOT_W = TRIG_LATENCY + NUM_ANT;
  localparam int ANT_W = $clog2(NUM_ANT);
  localparam int PRODUCT_W = SMP_W + TRIG_W + 1;
  localparam int ROTATE_SHIFT = TRIG_W - 1;
  localparam int ROUND_W = PRODUCT_W - ROTATE_SHIFT;

  // NCO state
  logic signed [    NCO_W-1:0]            freq_r;
  logic        [  NUM_ANT-1:0][NCO_W-1:0] phase_r;
  logic                                   step_r;
  logic                                   clear_r;
  logic                                   fine_r;
  logic                                   fine_nxt;
  logic                                   trim_take;
  logic                                   trim_pend_r;
  logic signed [    NCO_W-1:0]            trim_freq_r;
  logic        [SMP_IDX_W-1:0]            trim_idx_r;
  logic signed [    NCO_W-1:0]            freq_base;
  logic        [SMP_IDX_W-1:0]            trim_rel;
  logic                                   trim_due;

  // sample under work
  smp_set_t                               data_r;
  logic        [SMP_IDX_W-1:0]            idx_r;
  logic        [SMP_IDX_W-1:0]            idx_hold_r;

  // sine and cosine
  logic                                   phase_valid;
  logic        [    ANT_W-1:0]            phase_ant;
  logic                                   trig_valid;
  logic signed [   TRIG_W-1:0]            cos_val;
  logic signed [   TRIG_W-1:0]            sin_val;

  // antenna slots
  logic        [   SLOT_W-1:0]            slot_r;
  logic        [    ANT_W-1:0]            mul_ant;
  logic        [    ANT_W-1:0]            prod_ant;
  logic                                   prod_valid;
  logic signed [PRODUCT_W-1:0]            prod_re;
  logic signed [PRODUCT_W-1:0]            prod_im;

  // output
  smp_set_t                               rot_r;
  logic                                   rot_valid_r;
  logic        [SMP_IDX_W-1:0]            rot_idx_r;

  // round and saturate a rotated component
  function automatic logic signed [SMP_W-1:0] round_rot(logic signed [PRODUCT_W-1:0] value);
    logic signed [ROUND_W-1:0] rounded;
    rounded = ROUND_W'((value + PRODUCT_W'(1 << (ROTATE_SHIFT - 1))) >>> ROTATE_SHIFT);
    if (rounded > ROUND_W'((1 << (SMP_W - 1)) - 1)) return {1'b0, {(SMP_W - 1) {1'b1}}};
    if (rounded < -ROUND_W'(1 << (SMP_W - 1))) return {1'b1, {(SMP_W - 1) {1'b0}}};
    return SMP_W'(rounded);
  endfunction

  // track the fine load since the last clear
  always_comb begin
    fine_nxt = fine_r;
    if (i_in_valid && i_nco_clear) fine_nxt = 1'b0;
    else if (i_in_valid && i_nco_load && i_nco_fine) fine_nxt = 1'b1;
  end

  // Judge a trim by the flag after this cycle's clear or load, because the trim is pending only
  // from the next cycle. A trim of a pre-empted packet that arrives after the restart clear is
  // dropped here, even after the next packet's coarse load.
  assign trim_take = i_trim_valid && fine_nxt;

  // apply a load and a due trim to the increment
  assign trim_rel  = i_in_idx - trim_idx_r;
  assign trim_due  = trim_pend_r && !trim_rel[SMP_IDX_W-1];
  assign freq_base = i_nco_load ? i_nco_freq : freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_r      <= '0;
      fine_r      <= 1'b0;
      trim_pend_r <= 1'b0;
    end else begin
      fine_r <= fine_nxt;
      if (i_in_valid && i_nco_clear) begin
        freq_r <= '0;
      end else if (i_in_valid) begin
        freq_r <= trim_due ? freq_base + trim_freq_r : freq_base;
      end
      if (trim_take) begin
        trim_pend_r <= 1'b1;
      end else if (i_in_valid && (i_nco_clear || trim_due)) begin
        trim_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_freq_r <= '0;
      trim_idx_r  <= '0;
    end else if (trim_take) begin
      trim_freq_r <= i_trim_freq;
      trim_idx_r  <= i_trim_idx;
    end
  end

  // advance every antenna phase one step per sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r  <= 1'b0;
      clear_r <= 1'b0;
      phase_r <= '0;
    end else begin
      step_r  <= i_in_valid;
      clear_r <= i_in_valid && i_nco_clear;
      for (int a = 0; a < NUM_ANT; a++) begin
        if (step_r) phase_r[a] <= clear_r ? '0 : phase_r[a] + freq_r;
      end
    end
  end

  // register the sample set
  always_ff @(posedge i_clk) begin
    if (i_in_valid) data_r <= i_in_data;
  end

  // carry the sample index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idx_r      <= '0;
      idx_hold_r <= '0;
    end else begin
      if (i_in_valid) idx_r <= i_in_idx;
      if (step_r) idx_hold_r <= idx_r;
    end
  end

  // step through the antenna slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_r <= '0;
    else slot_r <= {slot_r[SLOT_W-2:0], step_r};
  end

  // Antenna a reads the sine table in slot a and the multiplier in slot TRIG_LATENCY + a,
  // when the table returns its sine and cosine.
  always_comb begin
    phase_ant = '0;
    mul_ant   = '0;
    for (int a = 1; a < NUM_ANT; a++) begin
      if (slot_r[a]) phase_ant = ANT_W'(a);
      if (slot_r[TRIG_LATENCY+a]) mul_ant = ANT_W'(a);
    end
  end

  // feed the table in the first NUM_ANT slots
  assign phase_valid = |slot_r[NUM_ANT-1:0];

  // look up each antenna phase in turn
  oui_sincos #(
      .PHASE_W(NCO_W),
      .OUT_W  (TRIG_W)
  ) u_sincos (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(phase_valid),
      .i_phase(phase_r[phase_ant]),
      .o_valid(trig_valid),
      .o_cos  (cos_val),
      .o_sin  (sin_val)
  );

  // derotate the antennas in turn
  oui_cmul #(
      .A_W(SMP_W),
      .B_W(TRIG_W)
  ) u_cmul (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (trig_valid),
      .i_a_re  (data_r[mul_ant].re),
      .i_a_im  (data_r[mul_ant].im),
      .i_b_re  (cos_val),
      .i_b_im  (sin_val),
      .i_conj_b(1'b1),
      .o_valid (prod_valid),
      .o_p_re  (prod_re),
      .o_p_im  (prod_im)
  );

  // carry the antenna alongside its product
  oui_delay #(
      .WIDTH(ANT_W),
      .DEPTH(2)
  ) u_antenna_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data (mul_ant),
      .o_valid(),
      .o_data (prod_ant)
  );

  // round into the output set
  always_ff @(posedge i_clk) begin
    if (prod_valid) begin
      rot_r[prod_ant].re <= round_rot(prod_re);
      rot_r[prod_ant].im <= round_rot(prod_im);
    end
  end

  // flag the complete set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rot_valid_r <= 1'b0;
    else rot_valid_r <= prod_valid && (prod_ant == ANT_W'(NUM_ANT - 1));
  end

  // hold the index of the complete set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rot_idx_r <= '0;
    else if (prod_valid && (prod_ant == ANT_W'(NUM_ANT - 1))) rot_idx_r <= idx_hold_r;
  end

  assign o_rot_valid = rot_valid_r;
  assign o_rot_data  = rot_r;
  assign o_rot_idx   = rot_idx_r;

`ifndef SYNTHESIS
  // samples keep the ten-cycle spacing the slots rely on
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid |-> ##1 !i_in_valid [* (SMP_PERIOD - 1)]);

  // at most one trim is pending
  a_trim_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trim_valid |-> !trim_pend_r);

  // a pending trim belongs to the packet whose fine load is in place
  a_trim_fine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_pend_r |-> fine_r);

  // a trim is pending after its cycle exactly when the fine flag is set
  a_trim_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trim_valid |=> trim_pend_r == fine_r);

  // the fine mark comes only with a load
  a_fine_with_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_nco_fine |-> i_nco_load);

  // the sine and cosine of each antenna arrive in its multiplier slot
  a_trig_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trig_valid == (|slot_r[SLOT_W-1:TRIG_LATENCY]));

  // Every antenna keeps its own accumulator for the per-antenna NCO, and the shared increment
  // and clear keep the four phases equal at each sample.
  a_phase_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_r[0] |-> (phase_r == {NUM_ANT{phase_r[0]}}));

  // a load or clear only comes with a sample
  a_cmd_with_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_nco_load || i_nco_clear) |-> i_in_valid);

  // the output follows its sample by a fixed latency
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_valid |-> ##12 o_rot_valid);
`endif

endmodule
