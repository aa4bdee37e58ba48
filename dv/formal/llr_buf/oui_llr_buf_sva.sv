// LLR buffer concurrent assertions

module oui_llr_buf_sva
  import oui_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int LATENCY = 4,
    localparam int QUEUE   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 16),
    localparam int RAM_W   = $clog2(DEPTH + 1)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_llr_valid,
    input logic                       i_credit_ret,
    input logic                       i_tvalid,
    input logic                       i_tready,
    input logic      [LLR_DATA_W-1:0] i_tdata,
    input logic      [LLR_USER_W-1:0] i_tuser,
    input logic                       i_tlast,
    input logic                       i_overflow,
    input logic                       i_pending,
    input logic      [     RAM_W-1:0] i_ram_count,
    input logic                       i_armed,
    input logic      [   COUNT_W-1:0] i_credit,
    input logic      [   COUNT_W-1:0] i_held,
    input logic                       i_track_in,
    input logic                       i_track_exit,
    input llr_beat_t                  i_track_beat,
    input logic                       i_track_late
);

  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_armed);

  // AXI4-Stream stability
  a_llr_axi_hold :
  assert property (i_rst_n && i_tvalid && !i_tready |=> i_tvalid && $stable(
      i_tdata
  ) && $stable(
      i_tuser
  ) && $stable(
      i_tlast
  ));

  // every beat leaves once and in order
  a_llr_order :
  assert property (i_track_exit |-> (i_tdata == i_track_beat.data)
      && (i_tuser == i_track_beat.user) && (i_tlast == i_track_beat.last));

  // occupancy flag
  a_llr_pending :
  assert property (i_pending == (i_held != '0));

  // credit and occupancy
  a_llr_credit_sum :
  assert property ((i_credit + COUNT_W'(i_ram_count) + COUNT_W'(i_credit_ret)) == COUNT_W'(DEPTH));
  a_llr_ram_depth :
  assert property (i_ram_count <= RAM_W'(DEPTH));
  a_llr_unit_depth :
  assert property (i_held <= COUNT_W'(DEPTH + QUEUE));
  a_llr_no_overflow :
  assert property (!i_overflow);

  // progress with TREADY high
  a_llr_latency :
  assert property (disable iff (!i_armed || !i_rst_n)
      i_llr_valid && (i_held == '0) |-> ##LATENCY i_tvalid);
  a_llr_progress :
  assert property (i_track_in |-> !i_track_late);

endmodule
