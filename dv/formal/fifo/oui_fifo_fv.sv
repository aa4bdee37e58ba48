// FIFO formal harness

module oui_fifo_fv #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,
    input logic             i_mark
);

  logic [  WIDTH-1:0] data;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;
  logic               armed;
  logic [COUNT_W-1:0] ref_count;
  logic               accept;
  logic               take;
  logic               track_in;
  logic [COUNT_W-1:0] track_ahead;
  logic [COUNT_W-1:0] track_wait;
  logic [  WIDTH-1:0] track_data;
  logic               track_exit;
  logic               head_check_r;
  logic [  WIDTH-1:0] head_data_r;

  oui_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .i_pop  (i_pop),
      .o_data (data),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  oui_fifo_ref #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ref (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_push),
      .i_data       (i_data),
      .i_pop        (i_pop),
      .i_mark       (i_mark),
      .o_armed      (armed),
      .o_count      (ref_count),
      .o_accept     (accept),
      .o_take       (take),
      .o_track_in   (track_in),
      .o_track_ahead(track_ahead),
      .o_track_wait (track_wait),
      .o_track_data (track_data),
      .o_track_exit (track_exit)
  );

  // start in reset
  m_reset_first :
  assume property (@(posedge i_clk) armed || !i_rst_n);

  // count and flags
  a_fifo_count :
  assert property (@(posedge i_clk) !armed || (count == ref_count));
  a_fifo_empty :
  assert property (@(posedge i_clk) !armed || (empty == (ref_count == '0)));
  a_fifo_full :
  assert property (@(posedge i_clk) !armed || (full == (ref_count == COUNT_W'(DEPTH))));
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) !armed || (count <= COUNT_W'(DEPTH)));

  // tracked word
  a_fifo_order :
  assert property (@(posedge i_clk) !(armed && track_exit) || (data == track_data));
  a_fifo_held :
  assert property (@(posedge i_clk) !(armed && track_in) || (track_ahead < count));
  a_fifo_progress :
  assert property (@(posedge i_clk) !(armed && track_in)
      || (!empty && (track_wait < COUNT_W'(DEPTH))));

  // a word pushed into an empty FIFO is at the head in the next cycle
`ifdef FORMAL
  initial head_check_r = 1'b0;
`endif
  always_ff @(posedge i_clk) begin
    head_check_r <= armed && i_rst_n && i_push && empty;
    head_data_r  <= i_data;
  end

  a_fifo_head :
  assert property (@(posedge i_clk) !head_check_r || (!empty && (data == head_data_r)));

  // reachability
  c_fifo_full :
  cover property (@(posedge i_clk) armed && full && i_push && i_pop && i_rst_n);
  c_fifo_deep_exit :
  cover property (@(posedge i_clk) armed && track_exit && (track_wait == COUNT_W'(DEPTH - 1)));

endmodule
