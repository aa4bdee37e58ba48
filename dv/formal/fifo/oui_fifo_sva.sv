// FIFO concurrent assertions

module oui_fifo_sva #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_push,
    input logic [  WIDTH-1:0] i_data,
    input logic [  WIDTH-1:0] i_fifo_data,
    input logic               i_empty,
    input logic               i_full,
    input logic [COUNT_W-1:0] i_count,
    input logic               i_armed,
    input logic [COUNT_W-1:0] i_ref_count,
    input logic               i_track_in,
    input logic [COUNT_W-1:0] i_track_ahead,
    input logic [COUNT_W-1:0] i_track_wait,
    input logic [  WIDTH-1:0] i_track_data,
    input logic               i_track_exit
);

  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_armed);

  // count and flags
  a_fifo_count :
  assert property (i_count == i_ref_count);
  a_fifo_empty :
  assert property (i_empty == (i_ref_count == '0));
  a_fifo_full :
  assert property (i_full == (i_ref_count == COUNT_W'(DEPTH)));
  a_fifo_no_overflow :
  assert property (i_count <= COUNT_W'(DEPTH));

  // tracked word
  a_fifo_order :
  assert property (i_track_exit |-> (i_fifo_data == i_track_data));
  a_fifo_held :
  assert property (i_track_in |-> (i_track_ahead < i_count));
  a_fifo_progress :
  assert property (i_track_in |-> !i_empty && (i_track_wait < COUNT_W'(DEPTH)));

  // a word pushed into an empty FIFO is at the head in the next cycle
  a_fifo_head :
  assert property (i_rst_n && i_push && i_empty |=> !i_empty && (i_fifo_data == $past(i_data)));

endmodule
