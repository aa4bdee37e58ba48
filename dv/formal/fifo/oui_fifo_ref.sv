// FIFO reference count and tracked word

module oui_fifo_ref #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    input  logic               i_mark,
    output logic               o_armed,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_accept,
    output logic               o_take,
    output logic               o_track_in,
    output logic [COUNT_W-1:0] o_track_ahead,
    output logic [COUNT_W-1:0] o_track_wait,
    output logic [  WIDTH-1:0] o_track_data,
    output logic               o_track_exit
);

  logic               armed_r;
  logic [COUNT_W-1:0] count_r;
  logic               track_in_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [COUNT_W-1:0] wait_r;
  logic [  WIDTH-1:0] track_data_r;
  logic               accept;
  logic               take;
  logic               track_start;
  logic               track_exit;

  // Hold every check off until the first reset. The register starts low in formal and in
  // simulation, whatever the power-up state of the design.
  // verilator lint_off MULTIDRIVEN
  initial armed_r = 1'b0;
  always_ff @(posedge i_clk) armed_r <= armed_r || !i_rst_n;
  // verilator lint_on MULTIDRIVEN

  // count accepted words, ignoring a push into full and a pop from empty
  assign take   = i_rst_n && i_pop && (count_r != '0);
  assign accept = i_rst_n && i_push && ((count_r != COUNT_W'(DEPTH)) || take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else count_r <= count_r + COUNT_W'(accept) - COUNT_W'(take);
  end

  // follow one marked word to the output
  assign track_start = accept && i_mark && !track_in_r;
  assign track_exit  = track_in_r && take && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_in_r <= 1'b0;
      ahead_r    <= '0;
      wait_r     <= '0;
    end else if (track_start) begin
      track_in_r <= 1'b1;
      ahead_r    <= count_r - COUNT_W'(take);
      wait_r     <= '0;
    end else if (track_exit) begin
      track_in_r <= 1'b0;
    end else if (track_in_r && take) begin
      ahead_r <= ahead_r - 1'b1;
      wait_r  <= wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) track_data_r <= i_data;
  end

  assign o_armed       = armed_r;
  assign o_count       = count_r;
  assign o_accept      = accept;
  assign o_take        = take;
  assign o_track_in    = track_in_r;
  assign o_track_ahead = ahead_r;
  assign o_track_wait  = wait_r;
  assign o_track_data  = track_data_r;
  assign o_track_exit  = track_exit;

endmodule
