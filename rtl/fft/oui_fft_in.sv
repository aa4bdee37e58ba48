// FFT input FIFO, windows and flush

module oui_fft_in
  import oui_pkg::*;
  import oui_fft_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // derotated samples
    input  logic                      i_rot_valid,
    input  smp_set_t                  i_rot_data,
    input  logic      [SMP_IDX_W-1:0] i_rot_idx,
    // window descriptors
    input  logic                      i_desc_valid,
    output logic                      o_desc_ready,
    input  sym_desc_t                 i_desc,
    // pipeline input
    output logic                      o_push_valid,
    output logic                      o_push_real,
    output logic                      o_push_last,
    output smp_t                      o_push_data,
    // flush start
    output logic                      o_flush_valid,
    output sym_desc_t                 o_flush_desc
);

  localparam int GAP_W = ANT_W;

  // FIFO state
  logic      [FIFO_PTR_W-1:0] write_pointer_r;
  logic      [FIFO_PTR_W-1:0] read_pointer_r;
  logic      [FIFO_CNT_W-1:0] count_r;
  logic      [ SMP_IDX_W-1:0] head_index_r;
  logic                       fifo_full;
  logic                       fifo_empty;
  logic                       overwrite;
  logic                       pop;
  logic      [     SET_W-1:0] ram_read_data;

  // descriptor queue
  sym_desc_t                  desc_queue_r         [DESC_DEPTH];
  logic      [DESC_PTR_W-1:0] desc_write_pointer_r;
  logic      [DESC_PTR_W-1:0] desc_read_pointer_r;
  sym_desc_t                  head_desc;
  logic      [DESC_CNT_W-1:0] desc_count_r;
  logic      [DESC_CNT_W-1:0] desc_count_nxt;
  logic                       desc_ready_r;
  logic                       desc_take;
  logic                       desc_pop;

  // window reads
  logic      [     BIN_W-1:0] set_count_r;
  logic      [     GAP_W-1:0] gap_r;
  logic                       flush_due_r;
  logic      [ SMP_IDX_W-1:0] lead;
  logic                       older;
  logic                       discard;
  logic                       issue;
  logic                       issue_last;
  logic                       ram_valid_r;
  logic                       ram_last_r;
  sym_desc_t                  done_desc_r;

  // set shifter
  smp_set_t                   set_r;
  logic                       set_full_r;
  logic                       set_last_r;
  logic      [     ANT_W-1:0] antenna_r;
  logic                       window_end;

  // flush
  logic                       flush_active_r;
  logic      [   FRAME_W-1:0] flush_count_r;

  // push and flush outputs
  logic                       push_valid_r;
  logic                       push_real_r;
  logic                       push_last_r;
  smp_t                       push_data_r;
  logic                       flush_valid_r;
  sym_desc_t                  flush_desc_r;

  // decode FIFO state
  assign fifo_full = (count_r == FIFO_CNT_W'(FIFO_DEPTH));
  assign fifo_empty = (count_r == '0);

  // compare the head set with the current window start
  assign head_desc = desc_queue_r[desc_read_pointer_r];
  assign lead = head_index_r - head_desc.win;
  assign older = lead[SMP_IDX_W-1];

  // choose the head action
  assign discard = (desc_count_r != '0) && !fifo_empty && older;
  assign issue = (desc_count_r != '0) && !fifo_empty && !older && (gap_r == '0) && !flush_due_r;
  assign issue_last = issue && (set_count_r == BIN_W'(FFT_N - 1));
  assign pop = discard || issue;
  assign overwrite = i_rot_valid && fifo_full && !pop;

  // handshake the descriptor queue
  assign desc_take = i_desc_valid && desc_ready_r;
  assign desc_pop = issue_last;
  assign desc_count_nxt = desc_count_r + DESC_CNT_W'(desc_take) - DESC_CNT_W'(desc_pop);

  // Gate the RAM enables with reset, because a random pre-reset state would otherwise reach
  // the RAM on the first edge.
  oui_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(SET_W)
  ) u_fifo_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_rot_valid && i_rst_n),
      .i_wr_addr(write_pointer_r),
      .i_wr_data(i_rot_data),
      .i_rd_en  (issue && i_rst_n),
      .i_rd_addr(read_pointer_r),
      .o_rd_data(ram_read_data)
  );

  // track FIFO pointers and the head index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r   <= '0;
      read_pointer_r   <= '0;
      count_r    <= '0;
      head_index_r <= '0;
    end else begin
      if (i_rot_valid) write_pointer_r <= write_pointer_r + 1'b1;
      if (pop || overwrite) read_pointer_r <= read_pointer_r + 1'b1;
      if (i_rot_valid && !pop && !fifo_full) count_r <= count_r + 1'b1;
      else if (!i_rot_valid && pop) count_r <= count_r - 1'b1;
      if (pop || overwrite) head_index_r <= head_index_r + 1'b1;
      else if (i_rot_valid && fifo_empty) head_index_r <= i_rot_idx;
    end
  end

  // queue descriptors in a ring of two
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_count_r <= '0;
      desc_ready_r <= 1'b0;
      desc_write_pointer_r <= '0;
      desc_read_pointer_r <= '0;
    end else begin
      desc_count_r <= desc_count_nxt;
      desc_ready_r <= (desc_count_nxt < DESC_CNT_W'(DESC_DEPTH));
      if (desc_take) desc_write_pointer_r <= desc_write_pointer_r + 1'b1;
      if (desc_pop) desc_read_pointer_r <= desc_read_pointer_r + 1'b1;
    end
  end

  // Reset the ring because its head window is compared in every cycle, loaded or not.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < DESC_DEPTH; d++) desc_queue_r[d] <= '0;
      done_desc_r <= '0;
    end else begin
      if (desc_take) desc_queue_r[desc_write_pointer_r] <= i_desc;
      if (desc_pop) done_desc_r <= head_desc;
    end
  end

  // issue window reads, one set every four cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_count_r <= '0;
      gap_r       <= '0;
      flush_due_r <= 1'b0;
      ram_valid_r <= 1'b0;
      ram_last_r  <= 1'b0;
    end else begin
      if (issue_last) set_count_r <= '0;
      else if (issue) set_count_r <= set_count_r + 1'b1;
      if (issue) gap_r <= GAP_W'(NUM_ANT - 1);
      else if (gap_r != '0) gap_r <= gap_r - 1'b1;
      if (issue_last) flush_due_r <= 1'b1;
      else if (flush_active_r && (flush_count_r == FRAME_W'(FRAME_LEN - 1))) flush_due_r <= 1'b0;
      ram_valid_r <= issue;
      ram_last_r  <= issue_last;
    end
  end

  // register the RAM word, then shift its antennas out
  always_ff @(posedge i_clk) begin
    if (ram_valid_r) set_r <= smp_set_t'(ram_read_data);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_full_r <= 1'b0;
      set_last_r <= 1'b0;
      antenna_r  <= '0;
    end else begin
      if (ram_valid_r) begin
        set_full_r <= 1'b1;
        set_last_r <= ram_last_r;
        antenna_r  <= '0;
      end else if (set_full_r) begin
        antenna_r <= antenna_r + 1'b1;
        if (antenna_r == ANT_W'(NUM_ANT - 1)) set_full_r <= 1'b0;
      end
    end
  end

  // run the flush frame after the last value of a window
  assign window_end = set_full_r && set_last_r && (antenna_r == ANT_W'(NUM_ANT - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_active_r <= 1'b0;
      flush_count_r  <= '0;
    end else begin
      if (window_end) begin
        flush_active_r <= 1'b1;
        flush_count_r  <= '0;
      end else if (flush_active_r) begin
        flush_count_r <= flush_count_r + 1'b1;
        if (flush_count_r == FRAME_W'(FRAME_LEN - 1)) flush_active_r <= 1'b0;
      end
    end
  end

  // drive the pipeline input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r  <= 1'b0;
      push_real_r   <= 1'b0;
      push_last_r   <= 1'b0;
      flush_valid_r <= 1'b0;
    end else begin
      push_valid_r  <= set_full_r || flush_active_r;
      push_real_r   <= set_full_r;
      push_last_r   <= window_end;
      flush_valid_r <= flush_active_r && (flush_count_r == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    push_data_r <= set_full_r ? set_r[antenna_r] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flush_desc_r <= '0;
    else if (flush_active_r && (flush_count_r == '0)) flush_desc_r <= done_desc_r;
  end

  assign o_desc_ready  = desc_ready_r;
  assign o_push_valid  = push_valid_r;
  assign o_push_real   = push_real_r;
  assign o_push_last   = push_last_r;
  assign o_push_data   = push_data_r;
  assign o_flush_valid = flush_valid_r;
  assign o_flush_desc  = flush_desc_r;

`ifndef SYNTHESIS
  // FIFO never drops a set that the current window needs
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rot_valid && fifo_full && (desc_count_r != '0)) |-> pop);

  // every window starts on its own first sample
  a_window_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && (set_count_r == '0)) |-> (head_index_r == head_desc.win));

  // sample indices are consecutive
  a_index_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rot_valid && !fifo_empty) |-> (i_rot_idx == head_index_r + SMP_IDX_W'(count_r)));

  // flush runs at one value per cycle
  a_flush_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flush_active_r && (flush_count_r != FRAME_W'(FRAME_LEN - 1))) |=> flush_active_r);

  // no window value is pushed during a flush
  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(set_full_r && flush_active_r));

  // a waiting descriptor may be withdrawn but not changed
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_desc_valid && !desc_ready_r) |=> (!i_desc_valid || $stable(
      i_desc
  )));
`endif

endmodule
