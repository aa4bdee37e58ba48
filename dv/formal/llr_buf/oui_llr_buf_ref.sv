// LLR buffer reference credit and tracked beat

module oui_llr_buf_ref
  import oui_pkg::*;
#(
    parameter  int DEPTH   = 4,
    parameter  int LATENCY = 4,
    localparam int COUNT_W = $clog2(DEPTH + 16)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_llr_valid,
    input  llr_beat_t               i_llr,
    input  logic                    i_credit_ret,
    input  logic                    i_tvalid,
    input  logic                    i_tready,
    input  logic                    i_mark,
    output logic                    o_armed,
    output logic      [COUNT_W-1:0] o_credit,
    output logic      [COUNT_W-1:0] o_held,
    output logic                    o_track_in,
    output logic      [COUNT_W-1:0] o_track_ahead,
    output logic                    o_track_exit,
    output llr_beat_t               o_track_beat,
    output logic                    o_track_late,
    output logic      [LATENCY-1:0] o_fresh
);

  logic                    armed_r;
  logic      [COUNT_W-1:0] credit_r;
  logic      [COUNT_W-1:0] held_r;
  logic                    track_in_r;
  logic      [COUNT_W-1:0] ahead_r;
  logic      [COUNT_W-1:0] budget_r;
  logic                    ready_run_r;
  llr_beat_t               track_beat_r;
  logic      [LATENCY-1:0] fresh_r;
  logic                    write;
  logic                    leave;
  logic                    track_start;
  logic                    track_exit;

  // Hold every check off until the first reset. The register starts low in formal and in
  // simulation, whatever the power-up state of the design.
  // verilator lint_off MULTIDRIVEN
  initial armed_r = 1'b0;
  always_ff @(posedge i_clk) armed_r <= armed_r || !i_rst_n;
  // verilator lint_on MULTIDRIVEN

  // detector credit and beats held by the buffer
  assign write = i_rst_n && i_llr_valid;
  assign leave = i_rst_n && i_tvalid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= COUNT_W'(DEPTH);
      held_r   <= '0;
    end else begin
      credit_r <= credit_r - COUNT_W'(write) + COUNT_W'(i_credit_ret);
      held_r   <= held_r + COUNT_W'(write) - COUNT_W'(leave);
    end
  end

  // follow one marked beat to the port
  assign track_start = write && i_mark && !track_in_r;
  assign track_exit  = track_in_r && leave && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_in_r  <= 1'b0;
      ahead_r     <= '0;
      budget_r    <= '0;
      ready_run_r <= 1'b0;
    end else if (track_start) begin
      track_in_r  <= 1'b1;
      ahead_r     <= held_r - COUNT_W'(leave);
      budget_r    <= held_r - COUNT_W'(leave) + COUNT_W'(LATENCY);
      ready_run_r <= i_tready;
    end else if (track_exit) begin
      track_in_r <= 1'b0;
    end else if (track_in_r) begin
      if (leave) ahead_r <= ahead_r - 1'b1;
      budget_r    <= budget_r - 1'b1;
      ready_run_r <= ready_run_r && i_tready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) track_beat_r <= i_llr;
  end

  // A beat written into an empty buffer must reach the port LATENCY cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fresh_r <= '0;
    else fresh_r <= {fresh_r[LATENCY-2:0], write && (held_r == '0)};
  end

  assign o_armed       = armed_r;
  assign o_credit      = credit_r;
  assign o_held        = held_r;
  assign o_track_in    = track_in_r;
  assign o_track_ahead = ahead_r;
  assign o_track_exit  = track_exit;
  assign o_track_beat  = track_beat_r;
  assign o_track_late  = track_in_r && ready_run_r && (budget_r == '0) && !track_exit;
  assign o_fresh       = fresh_r;

endmodule
