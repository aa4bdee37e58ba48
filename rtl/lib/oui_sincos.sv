// Quarter-wave sine and cosine

module oui_sincos #(
    parameter int PHASE_W = 16,
    parameter int OUT_W   = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic        [PHASE_W-1:0] i_phase,
    output logic                      o_valid,
    output logic signed [  OUT_W-1:0] o_cos,
    output logic signed [  OUT_W-1:0] o_sin
);

  localparam int LUT_W = (PHASE_W < 12) ? PHASE_W : 12;
  localparam int DROP = PHASE_W - LUT_W;
  localparam int QUARTER_W = LUT_W - 2;
  localparam int QUARTER = 1 << QUARTER_W;
  localparam int MAGNITUDE_W = OUT_W - 1;
  localparam int LATENCY = 4;
  localparam real PI = 3.14159265358979323846;

  typedef logic [(QUARTER+1)*MAGNITUDE_W-1:0] table_t;

  // round((2^(OUT_W-1) - 1) sin(pi k / (2 QUARTER))) for k = 0 to QUARTER
  function automatic table_t make_table();
    table_t values;
    real    amp;
    amp = (2.0 ** MAGNITUDE_W) - 1.0;
    for (int k = 0; k <= QUARTER; k++) begin
      values[k*MAGNITUDE_W+:MAGNITUDE_W] =
          MAGNITUDE_W'($rtoi(amp * $sin(PI * k / (2.0 * QUARTER)) + 0.5));
    end
    return values;
  endfunction

  localparam table_t TABLE = make_table();

  logic        [    LATENCY-1:0] valid_r;
  logic        [      LUT_W-1:0] phase_r;
  logic        [    QUARTER_W:0] sin_addr_r;
  logic        [    QUARTER_W:0] cos_addr_r;
  logic        [            1:0] quad_r;
  logic        [MAGNITUDE_W-1:0] sin_mag_r;
  logic        [MAGNITUDE_W-1:0] cos_mag_r;
  logic                          sin_neg_r;
  logic                          cos_neg_r;
  logic signed [      OUT_W-1:0] sin_r;
  logic signed [      OUT_W-1:0] cos_r;
  logic        [  QUARTER_W-1:0] offset;
  logic        [            1:0] quad;

  // valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-2:0], i_valid};
  end

  // round the phase to the table grid
  always_ff @(posedge i_clk) begin
    if (DROP > 0) phase_r <= LUT_W'((i_phase + PHASE_W'(1 << (DROP - 1))) >> DROP);
    else phase_r <= LUT_W'(i_phase);
  end

  // pick the table addresses by quadrant
  assign quad   = phase_r[LUT_W-1-:2];
  assign offset = phase_r[QUARTER_W-1:0];

  always_ff @(posedge i_clk) begin
    quad_r <= quad;
    if (quad[0]) begin
      sin_addr_r <= (QUARTER_W + 1)'(QUARTER) - {1'b0, offset};
      cos_addr_r <= {1'b0, offset};
    end else begin
      sin_addr_r <= {1'b0, offset};
      cos_addr_r <= (QUARTER_W + 1)'(QUARTER) - {1'b0, offset};
    end
  end

  // read the table
  always_ff @(posedge i_clk) begin
    sin_mag_r <= TABLE[sin_addr_r*MAGNITUDE_W+:MAGNITUDE_W];
    cos_mag_r <= TABLE[cos_addr_r*MAGNITUDE_W+:MAGNITUDE_W];
    sin_neg_r <= quad_r[1];
    cos_neg_r <= quad_r[1] ^ quad_r[0];
  end

  // apply the quadrant signs
  always_ff @(posedge i_clk) begin
    sin_r <= sin_neg_r ? -OUT_W'(sin_mag_r) : OUT_W'(sin_mag_r);
    cos_r <= cos_neg_r ? -OUT_W'(cos_mag_r) : OUT_W'(cos_mag_r);
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_cos   = cos_r;
  assign o_sin   = sin_r;

`ifndef SYNTHESIS
  // table addresses stay inside the quarter
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[1] |-> (int'(sin_addr_r) <= QUARTER) && (int'(cos_addr_r) <= QUARTER));
`endif

endmodule
