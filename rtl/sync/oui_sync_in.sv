// Synchronizer input stage

module oui_sync_in
  import oui_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_smp_valid,
    input  logic     [  NUM_ANT-1:0][2*SMP_W-1:0] i_smp_data,
    output logic                                  o_accept,
    output logic     [SMP_IDX_W-1:0]              o_accept_index,
    output logic                                  o_in_valid,
    output smp_set_t                              o_in_data,
    output logic     [SMP_IDX_W-1:0]              o_in_idx,
    output logic                                  o_smp_err,
    output logic                                  o_smp_clip
);

  localparam int GAP_W = $clog2(SMP_PERIOD);
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(SMP_PERIOD - 1);
  localparam logic signed [SMP_W-1:0] SAMPLE_MAX = {1'b0, {(SMP_W - 1) {1'b1}}};
  localparam logic signed [SMP_W-1:0] SAMPLE_MIN = {1'b1, {(SMP_W - 1) {1'b0}}};

  logic     [    GAP_W-1:0] gap_r;
  logic     [SMP_IDX_W-1:0] count_r;
  logic                     valid_r;
  smp_set_t                 data_r;
  logic     [SMP_IDX_W-1:0] index_r;
  logic                     error_r;
  logic                     clip_r;
  logic                     accept;
  logic                     clip;
  smp_set_t                 sample;

  // unpack the port, I above Q
  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      sample[a].re = i_smp_data[a][2*SMP_W-1:SMP_W];
      sample[a].im = i_smp_data[a][SMP_W-1:0];
    end
  end

  // flag full-scale components
  always_comb begin
    clip = 1'b0;
    for (int a = 0; a < NUM_ANT; a++) begin
      if ((sample[a].re == SAMPLE_MAX) || (sample[a].re == SAMPLE_MIN) ||
          (sample[a].im == SAMPLE_MAX) || (sample[a].im == SAMPLE_MIN)) begin
        clip = 1'b1;
      end
    end
  end

  // accept a strobe ten or more cycles after the last one
  assign accept = i_smp_valid && (gap_r == GAP_FULL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r   <= GAP_FULL;
      count_r <= '0;
      valid_r <= 1'b0;
      index_r <= '0;
      error_r <= 1'b0;
      clip_r  <= 1'b0;
    end else begin
      valid_r <= accept;
      error_r <= i_smp_valid && !accept;
      clip_r  <= accept && clip;
      if (accept) begin
        gap_r   <= '0;
        count_r <= count_r + 1'b1;
        index_r <= count_r;
      end else if (gap_r != GAP_FULL) begin
        gap_r <= gap_r + 1'b1;
      end
    end
  end

  // register the sample set
  always_ff @(posedge i_clk) begin
    if (accept) data_r <= sample;
  end

  assign o_accept       = accept;
  assign o_accept_index = count_r;
  assign o_in_valid     = valid_r;
  assign o_in_data      = data_r;
  assign o_in_idx       = index_r;
  assign o_smp_err      = error_r;
  assign o_smp_clip     = clip_r;

`ifndef SYNTHESIS
  // accepted sets keep their spacing
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r |-> ##1 !valid_r [* (SMP_PERIOD - 1)]);
`endif

endmodule
