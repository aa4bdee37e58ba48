// LLR elastic buffer and AXI4-Stream output

module oui_ctl_llr_buf
  import oui_pkg::*;
#(
    parameter int DEPTH = LLR_BUF_DEPTH
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // beats from the detector
    input  logic                       i_llr_valid,
    input  llr_beat_t                  i_llr,
    output logic                       o_credit_ret,
    // AXI4-Stream
    output logic                       o_tvalid,
    input  logic                       i_tready,
    output logic      [LLR_DATA_W-1:0] o_tdata,
    output logic      [LLR_USER_W-1:0] o_tuser,
    output logic                       o_tlast,
    // status
    output logic                       o_overflow,
    output logic                       o_pending
);

  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int BEAT_W = $bits(llr_beat_t);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [ADDRESS_W-1:0] LAST_ADDR = ADDRESS_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_CAP = QUEUE_COUNT_W'(QUEUE_DEPTH);

  // RAM occupancy
  logic      [    ADDRESS_W-1:0] write_pointer_r;
  logic      [    ADDRESS_W-1:0] read_pointer_r;
  logic      [      COUNT_W-1:0] count_r;
  logic                          ram_full;
  logic                          ram_empty;
  logic                          write;
  logic                          read;
  logic      [       BEAT_W-1:0] read_data;

  // output side
  logic      [QUEUE_COUNT_W-1:0] side_count_r;
  logic                          read_valid_r;
  logic                          credit_r;
  logic                          queue_pop;
  logic      [       BEAT_W-1:0] queue_data;
  logic                          queue_empty;
  logic                          queue_full;
  logic      [QUEUE_COUNT_W-1:0] queue_count;
  logic                          out_load;
  logic                          out_take;
  logic                          tvalid_r;
  llr_beat_t                     out_r;
  logic                          overflow_r;

  assign ram_full = (count_r == FULL_COUNT);
  assign ram_empty = (count_r == '0);

  // Hold both RAM ports idle in reset, because the pointers and enables are random before the
  // first reset edge and the RAM takes no reset.
  assign write = i_rst_n && i_llr_valid && !ram_full;

  // read while the output side has room for the beat
  assign read = i_rst_n && !ram_empty && (side_count_r < QUEUE_CAP);

  // move the RAM pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
      read_pointer_r  <= '0;
      count_r         <= '0;
    end else begin
      if (write) write_pointer_r <= (write_pointer_r == LAST_ADDR) ? '0 : write_pointer_r + 1'b1;
      if (read) read_pointer_r <= (read_pointer_r == LAST_ADDR) ? '0 : read_pointer_r + 1'b1;
      if (write && !read) count_r <= count_r + 1'b1;
      else if (read && !write) count_r <= count_r - 1'b1;
    end
  end

  oui_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write),
      .i_wr_addr(write_pointer_r),
      .i_wr_data(i_llr),
      .i_rd_en  (read),
      .i_rd_addr(read_pointer_r),
      .o_rd_data(read_data)
  );

  // count beats on their way out and return credit
  assign out_take = tvalid_r && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_count_r <= '0;
      read_valid_r <= 1'b0;
      credit_r     <= 1'b0;
      overflow_r   <= 1'b0;
    end else begin
      read_valid_r <= read;
      credit_r     <= read;
      overflow_r   <= i_llr_valid && ram_full;
      if (read && !out_take) side_count_r <= side_count_r + 1'b1;
      else if (out_take && !read) side_count_r <= side_count_r - 1'b1;
    end
  end

  // output queue
  assign out_load  = !tvalid_r || i_tready;
  assign queue_pop = out_load && !queue_empty;

  oui_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (read_valid_r),
      .i_data (read_data),
      .i_pop  (queue_pop),
      .o_data (queue_data),
      .o_empty(queue_empty),
      .o_full (queue_full),
      .o_count(queue_count)
  );

  // output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tvalid_r <= 1'b0;
    else if (out_load) tvalid_r <= !queue_empty;
  end

  // Reset the beat too, so that TLAST and the data are known out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_r <= '0;
    else if (queue_pop) out_r <= queue_data;
  end

  assign o_credit_ret = credit_r;
  assign o_tvalid     = tvalid_r;
  assign o_tdata      = out_r.data;
  assign o_tuser      = out_r.user;
  assign o_tlast      = out_r.last;
  assign o_overflow   = overflow_r;
  assign o_pending    = !ram_empty || (side_count_r != '0);

`ifndef SYNTHESIS
  // AXI4-Stream stability
  a_axi_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tvalid && !i_tready) |=> (o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tuser
  ) && $stable(
      o_tlast
  )));

  // the detector never writes without credit
  a_no_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_valid |-> !ram_full);

  // output side within its capacity
  a_side_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_count_r <= QUEUE_CAP);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r |-> (!queue_full || queue_pop));
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      side_count_r == QUEUE_COUNT_W'(read_valid_r) + queue_count + QUEUE_COUNT_W'(tvalid_r));

  // credit return and a beat out together
  c_credit_with_output :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_credit_ret && o_tvalid && i_tready);
`endif

endmodule
