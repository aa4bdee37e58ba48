// LLR buffer formal harness

module oui_llr_buf_fv
  import oui_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int LATENCY = 4,
    localparam int QUEUE   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 16),
    localparam int RAM_W   = $clog2(DEPTH + 1),
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int BEAT_W  = $bits(llr_beat_t)
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_llr_valid,
    input llr_beat_t i_llr,
    input logic      i_tready,
    input logic      i_mark
);

  logic                       credit_ret;
  logic                       tvalid;
  logic      [LLR_DATA_W-1:0] tdata;
  logic      [LLR_USER_W-1:0] tuser;
  logic                       tlast;
  logic                       overflow;
  logic                       pending;
  logic                       armed;
  logic      [   COUNT_W-1:0] credit;
  logic      [   COUNT_W-1:0] held;
  logic                       track_in;
  logic      [   COUNT_W-1:0] track_ahead;
  logic                       track_exit;
  llr_beat_t                  track_beat;
  logic                       track_late;
  logic      [   LATENCY-1:0] fresh;
  logic      [     RAM_W-1:0] ram_count;
  logic                       hold_r;
  logic      [     RAM_W-1:0] side_count;
  logic                       out_valid;
  logic                       read_valid;
  logic      [     RAM_W-1:0] queue_count;
  logic      [    BEAT_W-1:0] located;
  logic      [   COUNT_W-1:0] rest;
  logic      [LLR_DATA_W-1:0] hold_data_r;
  logic      [LLR_USER_W-1:0] hold_user_r;
  logic                       hold_last_r;

  oui_ctl_llr_buf #(
      .DEPTH(DEPTH)
  ) dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_llr_valid (i_llr_valid),
      .i_llr       (i_llr),
      .o_credit_ret(credit_ret),
      .o_tvalid    (tvalid),
      .i_tready    (i_tready),
      .o_tdata     (tdata),
      .o_tuser     (tuser),
      .o_tlast     (tlast),
      .o_overflow  (overflow),
      .o_pending   (pending)
  );

  oui_llr_buf_ref #(
      .DEPTH  (DEPTH),
      .LATENCY(LATENCY)
  ) u_ref (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_llr_valid  (i_llr_valid),
      .i_llr        (i_llr),
      .i_credit_ret (credit_ret),
      .i_tvalid     (tvalid),
      .i_tready     (i_tready),
      .i_mark       (i_mark),
      .o_armed      (armed),
      .o_credit     (credit),
      .o_held       (held),
      .o_track_in   (track_in),
      .o_track_ahead(track_ahead),
      .o_track_exit (track_exit),
      .o_track_beat (track_beat),
      .o_track_late (track_late),
      .o_fresh      (fresh)
  );

  // RAM occupancy seen through the hierarchy
  assign ram_count   = dut.count_r;

  // Find the word at the tracked position. From the port backwards the buffer holds the output
  // register, the queue, the RAM read register and the RAM itself.
  assign side_count  = RAM_W'(dut.side_count_r);
  assign out_valid   = dut.tvalid_r;
  assign read_valid  = dut.read_valid_r;
  assign queue_count = RAM_W'(dut.queue_count);

  always_comb begin
    rest = track_ahead;
    if (rest < COUNT_W'(out_valid)) begin
      located = dut.out_r;
    end else begin
      rest = rest - COUNT_W'(out_valid);
      if (rest < COUNT_W'(queue_count)) begin
        located = dut.u_queue.mem_r[2'(COUNT_W'(dut.u_queue.rd_ptr_r)+rest)];
      end else begin
        rest = rest - COUNT_W'(queue_count);
        if (rest < COUNT_W'(read_valid)) begin
          located = dut.u_ram.g_flops.rd_data_r;
        end else begin
          rest = rest - COUNT_W'(read_valid);
          located = dut.u_ram.g_flops.mem_r[ADDR_W'((COUNT_W'(dut.read_pointer_r)+rest)%DEPTH)];
        end
      end
    end
  end

  // start in reset and write only with credit
  m_reset_first :
  assume property (@(posedge i_clk) armed || !i_rst_n);
  m_credit :
  assume property (@(posedge i_clk) !(armed && i_rst_n && i_llr_valid) || (credit != '0));


  // remember a stalled beat
`ifdef FORMAL
  initial hold_r = 1'b0;
`endif
  always_ff @(posedge i_clk) begin
    hold_r      <= armed && i_rst_n && tvalid && !i_tready;
    hold_data_r <= tdata;
    hold_user_r <= tuser;
    hold_last_r <= tlast;
  end

  // every beat leaves once and in order
  a_llr_order :
  assert property (@(posedge i_clk) !(armed && track_exit) || ((tdata == track_beat.data)
      && (tuser == track_beat.user) && (tlast == track_beat.last)));

  // These lemmas place the tracked beat and let the proof close by induction.
  a_llr_split :
  assert property (@(posedge i_clk) !armed || (held == COUNT_W'(ram_count) + COUNT_W'(side_count)));
  a_llr_side :
  assert property (@(posedge i_clk) !armed
      || (side_count == RAM_W'(out_valid) + queue_count + RAM_W'(read_valid)));
  a_llr_ram_ptr :
  assert property (@(posedge i_clk) !armed
      || ((COUNT_W'(dut.write_pointer_r) + COUNT_W'(DEPTH) - COUNT_W'(dut.read_pointer_r)) % DEPTH
      == COUNT_W'(ram_count) % DEPTH));
  a_llr_ptr_range :
  assert property (@(posedge i_clk) !armed
      || ((dut.write_pointer_r <= ADDR_W'(DEPTH - 1)) && (dut.read_pointer_r <= ADDR_W'(DEPTH - 1))));
  a_llr_queue_ptr :
  assert property (@(posedge i_clk) !armed
      || (2'(dut.u_queue.wr_ptr_r - dut.u_queue.rd_ptr_r) == 2'(queue_count)));
  a_llr_track_ahead :
  assert property (@(posedge i_clk) !(armed && track_in)
      || (track_ahead < COUNT_W'(ram_count) + COUNT_W'(side_count)));
  a_llr_located :
  assert property (@(posedge i_clk) !(armed && track_in) || (located == BEAT_W'(track_beat)));
  a_llr_side_range :
  assert property (@(posedge i_clk) !armed
      || ((side_count <= RAM_W'(QUEUE)) && (queue_count <= RAM_W'(QUEUE))));

  // AXI4-Stream stability
  a_llr_axi_hold :
  assert property (@(posedge i_clk) !hold_r || (tvalid && (tdata == hold_data_r)
      && (tuser == hold_user_r) && (tlast == hold_last_r)));

  // occupancy flag
  a_llr_pending :
  assert property (@(posedge i_clk) !armed || (pending == (held != '0)));

  // credit and occupancy
  a_llr_credit_sum :
  assert property (@(posedge i_clk) !armed
      || ((credit + COUNT_W'(ram_count) + COUNT_W'(credit_ret)) == COUNT_W'(DEPTH)));
  a_llr_ram_depth :
  assert property (@(posedge i_clk) !armed || (ram_count <= RAM_W'(DEPTH)));
  a_llr_unit_depth :
  assert property (@(posedge i_clk) !armed || (held <= COUNT_W'(DEPTH + QUEUE)));
  a_llr_no_overflow :
  assert property (@(posedge i_clk) !armed || !overflow);

  // progress with TREADY high
  a_llr_latency :
  assert property (@(posedge i_clk) !(armed && fresh[LATENCY-1]) || tvalid);
  a_llr_progress :
  assert property (@(posedge i_clk) !armed || !track_late);

  // reachability
  c_llr_full :
  cover property (@(posedge i_clk) armed && (held == COUNT_W'(DEPTH + QUEUE)));
  c_llr_deep_exit :
  cover property (@(posedge i_clk) armed && track_exit && (held == COUNT_W'(DEPTH + QUEUE)));
  c_llr_stream :
  cover property (@(posedge i_clk) armed && track_exit && fresh[LATENCY-1]);

endmodule
