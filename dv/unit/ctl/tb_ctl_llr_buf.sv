// LLR elastic buffer testbench

module tb_ctl_llr_buf;

  import oui_pkg::*;

  localparam int DEPTH = LLR_BUF_DEPTH;
  localparam int BEATS_PER_PHASE = 6000;

  logic                       clk;
  logic                       rst_n;
  logic                       llr_valid;
  llr_beat_t                  llr;
  logic                       credit_ret;
  logic                       tvalid;
  logic                       tready;
  logic      [LLR_DATA_W-1:0] tdata;
  logic      [LLR_USER_W-1:0] tuser;
  logic                       tlast;
  logic                       overflow;
  logic                       pending;

  oui_ctl_llr_buf u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_llr_valid (llr_valid),
      .i_llr       (llr),
      .o_credit_ret(credit_ret),
      .o_tvalid    (tvalid),
      .i_tready    (tready),
      .o_tdata     (tdata),
      .o_tuser     (tuser),
      .o_tlast     (tlast),
      .o_overflow  (overflow),
      .o_pending   (pending)
  );

  // reference queue and detector model
  llr_beat_t sent_q             [$];
  int        credit;
  int        errors;
  int        sent;
  int        received;
  int        send_pct;
  int        ready_pct;
  int        ready_hold;
  longint    cycle;
  longint    write_cycle_q      [$];
  int        max_fill;
  longint    first_tvalid_cycle;
  logic      tvalid_seen;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // make a random beat numbered by the running count
  function automatic llr_beat_t make_beat(int n);
    llr_beat_t beat;
    beat.data = {$urandom(), $urandom()};
    beat.user = LLR_USER_W'({$urandom(), n});
    beat.last = 1'($urandom_range(0, 7) == 0);
    return beat;
  endfunction

  // drive the detector side and the sink on the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      llr_valid <= 1'b0;
      tready    <= 1'b0;
    end else begin
      if ((credit > 0) && ($urandom_range(
              1, 100
          ) <= send_pct) && (sent < BEATS_PER_PHASE * 8)) begin
        llr_valid <= 1'b1;
        llr       <= make_beat(sent);
      end else begin
        llr_valid <= 1'b0;
      end
      if (ready_hold > 0) begin
        ready_hold <= ready_hold - 1;
        tready     <= 1'b0;
      end else begin
        tready <= ($urandom_range(1, 100) <= ready_pct);
      end
    end
  end

  // check the port on the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // note the first tvalid
      if (tvalid && !tvalid_seen) begin
        tvalid_seen = 1'b1;
        first_tvalid_cycle = cycle;
      end

      // take a written beat
      if (llr_valid) begin
        sent_q.push_back(llr);
        write_cycle_q.push_back(cycle);
        sent   = sent + 1;
        credit = credit - 1;
      end

      // follow the credit
      if (credit_ret) credit = credit + 1;
      if (credit > DEPTH) begin
        $display("ERROR: credit %0d above the depth", credit);
        errors++;
      end
      if (DEPTH - credit > max_fill) max_fill = DEPTH - credit;
      if (overflow) begin
        $display("ERROR: overflow flagged");
        errors++;
      end

      // compare a beat out
      if (tvalid && tready) begin
        llr_beat_t exp_beat;
        if (sent_q.size() == 0) begin
          $display("ERROR: beat out with nothing sent");
          errors++;
        end else begin
          exp_beat = sent_q.pop_front();
          void'(write_cycle_q.pop_front());
          if ((tdata !== exp_beat.data) || (tuser !== exp_beat.user) || (tlast !== exp_beat.last))
          begin
            $display("ERROR: beat %0d expected %h/%h/%b got %h/%h/%b", received, exp_beat.data,
                     exp_beat.user, exp_beat.last, tdata, tuser, tlast);
            errors++;
          end
        end
        received++;
      end
    end
  end

  // wait until every sent beat has left and all credit is back
  task automatic drain();
    int guard;
    guard = 0;
    while (((sent_q.size() != 0) || (credit != DEPTH)) && (guard < 100000)) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) begin
      $display("ERROR: drain timed out, %0d beats left, credit %0d", sent_q.size(), credit);
      errors++;
    end
  endtask

  // run one traffic phase
  task automatic phase(string name, int send, int ready);
    int start;
    start     = sent;
    send_pct  = send;
    ready_pct = ready;
    max_fill  = 0;
    while (sent < start + BEATS_PER_PHASE) begin
      @(posedge clk);
      if ($urandom_range(0, 2999) == 0) ready_hold = $urandom_range(100, 2 * DEPTH);
    end
    send_pct = 0;
    drain();
    $display("phase %-14s send %3d%% ready %3d%%: %0d beats, peak fill %0d of %0d", name, send,
             ready, BEATS_PER_PHASE, max_fill, DEPTH);
  endtask

  // measure latency and throughput with the sink always ready
  task automatic rate_check();
    int first_out;
    longint first_write;
    int n_out;
    int gaps;
    send_pct   = 0;
    ready_pct  = 100;
    ready_hold = 0;
    repeat (4) @(posedge clk);

    // measure the latency of one beat into an empty buffer
    tvalid_seen = 1'b0;
    send_pct = 100;
    while (sent_q.size() == 0) @(posedge clk);
    send_pct = 0;
    first_write = write_cycle_q[0];
    while (!tvalid_seen) @(posedge clk);
    first_out = int'(first_tvalid_cycle - first_write);
    $display("latency: beat on the port %0d cycles after its write", first_out);
    if (first_out != 4) begin
      $display("ERROR: latency %0d, expected 4", first_out);
      errors++;
    end
    drain();

    // fill the buffer with the sink stopped, then check one beat per cycle out
    ready_pct = 0;
    send_pct  = 100;
    while (credit != 0) @(posedge clk);
    send_pct = 0;
    repeat (10) @(posedge clk);

    // expect the RAM and the four-beat output queue to be full
    if (sent_q.size() != DEPTH + 4) begin
      $display("ERROR: %0d beats held with the sink stopped, expected %0d", sent_q.size(),
               DEPTH + 4);
      errors++;
    end

    // release the sink and count idle cycles
    @(negedge clk);
    ready_pct = 100;
    n_out = 0;
    gaps = 0;
    @(posedge clk);
    while (sent_q.size() != 0) begin
      @(posedge clk);
      if (sent_q.size() != 0) begin
        if (tvalid) n_out++;
        else gaps++;
      end
    end
    $display("throughput: %0d beats with %0d idle cycles at full ready", n_out, gaps);
    if (gaps != 0) begin
      $display("ERROR: the port idled with beats in the buffer");
      errors++;
    end
    drain();
  endtask

  initial begin
    // reset the buffer
    errors      = 0;
    sent        = 0;
    received    = 0;
    credit      = DEPTH;
    send_pct    = 0;
    ready_pct   = 0;
    ready_hold  = 0;
    cycle       = 0;
    tvalid_seen = 1'b1;
    rst_n       = 1'b0;
    llr_valid   = 1'b0;
    tready      = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // run the rate check and the traffic phases
    rate_check();
    phase("ready-high", 100, 100);
    phase("ready-50", 100, 50);
    phase("ready-27", 30, 27);
    phase("bursty", 90, 80);
    phase("sparse", 10, 60);

    // reset in mid-traffic
    send_pct  = 90;
    ready_pct = 30;
    repeat (700) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    if (tvalid) begin
      $display("ERROR: tvalid high in reset");
      errors++;
    end
    sent = sent - sent_q.size();
    sent_q.delete();
    write_cycle_q.delete();
    credit = DEPTH;

    // restart after the reset
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (tvalid || pending) begin
      $display("ERROR: buffer not empty after reset");
      errors++;
    end
    phase("after-reset", 80, 50);

    // check every beat arrived
    if (received != sent) begin
      $display("ERROR: %0d beats sent, %0d received", sent, received);
      errors++;
    end
    if (errors == 0) $display("PASS tb_ctl_llr_buf: %0d beats checked", received);
    else $display("FAIL tb_ctl_llr_buf: %0d errors", errors);
    $finish;
  end

endmodule
