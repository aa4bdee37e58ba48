// Register race tests

// Count cycles as the header agent does. A transfer driven at the negedge of cycle n is in
// cycle n + 1, and an APB access that completes at the negedge of cycle n had its setup
// cycle in n - 1.
virtual class oui_test_race extends oui_test;
  localparam bit [11:0] STATUS_ADDR = 12'h040;
  localparam bit [11:0] LAST_HDR_ADDR = 12'h048;
  localparam bit [11:0] DISCARD_ADDR = 12'h074;
  localparam bit [11:0] CNT_CLEAR_ADDR = 12'h07c;
  localparam bit [31:0] CLEAR_DISCARD = 32'h2;

  // queue to setup lag
  int lag = -1;
  int n_trials = 0;
  string table_text = "";

  function new(string name);
    super.new(name);
  endfunction

  // start quietly
  function void quiet_start(oui_env env, int gap);
    oui_pkt_item pkt;
    pkt = make_pkt(BW_MAX, 1, 1, MOD_QPSK, 2);
    pkt.gap = gap;
    env.add_packet(pkt);
  endfunction

  // measure the pickup lag
  task calibrate(oui_env env);
    oui_apb_op op;
    longint queued;
    env.wait_cycles(4);
    queued = env.sys.cycle;
    op = env.apb.read(DISCARD_ADDR);
    while (!op.done && !env.wd.fired) env.wait_cycles(1);
    lag = int'(op.done_cycle - 1 - queued);
    oui_log::info($sformatf("APB setup cycle %0d cycles after the access is queued", lag));
    if (lag < 1 || lag > 2) oui_log::error($sformatf("APB pickup lag %0d outside 1 to 2", lag));
  endtask

  // place a setup cycle
  task place(oui_env env, oui_apb_op op_in, longint s, output oui_apb_op op);
    while (env.sys.cycle < s - lag && !env.wd.fired) env.wait_cycles(1);
    if (env.sys.cycle != s - lag)
      oui_log::error($sformatf(
                     "APB access for setup cycle %0d queued late, at %0d", s, env.sys.cycle));
    env.apb.op_q.push_back(op_in);
    op = op_in;
  endtask

  // name a relative cycle
  function string relative(string base, longint delta);
    if (delta == 0) return base;
    return $sformatf("%0s%0s%0d", base, (delta > 0) ? "+" : "-", (delta > 0) ? delta : -delta);
  endfunction

  // build an access
  function oui_apb_op new_op(bit write, bit [11:0] addr, bit [31:0] data);
    oui_apb_op op;
    op = new;
    op.write = write;
    op.addr = addr;
    op.data = data;
    return op;
  endfunction

  // wait and check the setup
  task wait_done(oui_env env, oui_apb_op op, longint s, string what);
    while (!op.done && !env.wd.fired) env.wait_cycles(1);
    if (op.aborted || op.slverr) oui_log::error($sformatf("%0s: APB access failed", what));
    if (op.done_cycle - 1 != s)
      oui_log::error($sformatf("%0s: setup cycle %0d, planned %0d", what, op.done_cycle - 1, s));
  endtask

  // count a trial
  task expect_value(string what, bit [31:0] got, bit [31:0] mask, bit [31:0] want);
    n_trials++;
    if ((got & mask) != (want & mask))
      oui_log::error($sformatf(
                     "%0s: read %08h, expected %08h under mask %08h", what, got, want, mask));
    else oui_log::info($sformatf("%0s: read %08h as expected", what, got));
  endtask
endclass

// race a DISCARD_CNT read
class oui_test_race_count_read extends oui_test_race;
  function new();
    super.new("race_count_read");
  endfunction

  virtual function void configure(oui_env env);
    quiet_start(env, 4000);
  endfunction

  virtual task body(oui_env env);
    calibrate(env);
    for (int offset = -3; offset <= 3; offset++) begin
      oui_apb_op op;
      longint h;
      longint s;
      int count;
      bit [31:0] want;

      // discard a return in cycle h
      count = env.hdr.n_discard;
      h = env.sys.cycle + 20;
      s = h - offset;
      env.hdr.stray_return(h);
      place(env, new_op(0, DISCARD_ADDR, 0), s, op);
      wait_done(env, op, s, "DISCARD_CNT read");

      // Expect the count held in the setup cycle of the read.
      want = (h <= s - 1) ? 32'(count + 1) : 32'(count);
      expect_value({"DISCARD_CNT read with the increment in cycle ", relative("S", h - s)},
                   op.rdata, 32'hffff, want);
      env.wait_cycles(8);

      // check the increment is kept
      s = env.sys.cycle + 4;
      place(env, new_op(0, DISCARD_ADDR, 0), s, op);
      wait_done(env, op, s, "DISCARD_CNT read after the race");
      expect_value("DISCARD_CNT after the race", op.rdata, 32'hffff, 32'(count + 1));
      env.wait_cycles(20);
    end
  endtask
endclass

// race a STATUS read
class oui_test_race_status_read extends oui_test_race;
  int nss [5] = '{1, 2, 1, 2, 1};
  int modu[5] = '{1, 2, 3, 0, 1};
  int len [5] = '{2, 3, 2, 3, 2};

  function new();
    super.new("race_status_read");
  endfunction

  virtual function void configure(oui_env env);
    foreach (nss[i]) begin
      oui_pkt_item pkt;
      pkt = make_pkt(BW_MAX, 1, nss[i], modu[i], len[i]);
      pkt.gap = 800;
      pkt.hdr_delay = 200;
      env.add_packet(pkt);
    end
  endfunction

  virtual task body(oui_env env);
    bit [31:0] last_hdr;
    calibrate(env);
    last_hdr = 0;
    foreach (nss[i]) begin
      oui_apb_op status_op;
      oui_apb_op hdr_op;
      longint h;
      longint s;
      int offset;
      int tag;
      bit [31:0] after;

      // find the accepting transfer
      offset = i - 2;
      wait_headers(env, i + 1);
      h = -1;
      foreach (env.hdr.ret_q[r]) begin
        if (env.hdr.ret_q[r].stray) continue;
        h   = env.hdr.ret_q[r].at;
        tag = env.hdr.ret_q[r].tag;
      end
      if (h < 0) begin
        oui_log::error($sformatf("packet %0d: no header return planned", i));
        continue;
      end
      s = h - offset;

      // read STATUS, then LAST_HDR
      place(env, new_op(0, STATUS_ADDR, 0), s, status_op);
      hdr_op = env.apb.read(LAST_HDR_ADDR);
      wait_done(env, status_op, s, "STATUS read");
      wait_done(env, hdr_op, s + 2, "LAST_HDR read");

      // check HDR_WAIT, LAST_HDR and BUSY
      expect_value({"STATUS read with the header accepted in cycle ", relative("S", h - s)},
                   status_op.rdata, 32'h3, (h <= s - 1) ? 32'h1 : 32'h3);
      after = 32'h8000_0000 | (32'(tag) << 24) | (32'(len[i]) << 8) | (32'(modu[i]) << 4) |
          32'(nss[i]);
      expect_value({"LAST_HDR read with the header accepted in cycle ", relative("S", h - s - 2)},
                   hdr_op.rdata, 32'h8f0f_ff37, (h <= s + 1) ? after : last_hdr);
      last_hdr = after;
    end
  endtask
endclass

// race a DISCARD_CNT clear
class oui_test_race_clear extends oui_test_race;
  function new();
    super.new("race_clear");
  endfunction

  virtual function void configure(oui_env env);
    quiet_start(env, 4000);
  endfunction

  virtual task body(oui_env env);
    calibrate(env);
    for (int offset = -3; offset <= 3; offset++) begin
      oui_apb_op clear_op;
      oui_apb_op read_op;
      oui_apb_op late_op;
      longint a;
      longint h;
      longint late_s;
      bit [31:0] want_now;
      bit [31:0] want_late;

      // discard one ahead
      a = env.sys.cycle + 40;
      h = a + offset;
      env.hdr.stray_return(a - 20);
      env.hdr.stray_return(h);

      // clear in a, read in a + 1
      place(env, new_op(1, CNT_CLEAR_ADDR, CLEAR_DISCARD), a - 1, clear_op);
      read_op = env.apb.read(DISCARD_ADDR);
      wait_done(env, clear_op, a - 1, "CNT_CLEAR write");
      wait_done(env, read_op, a + 1, "DISCARD_CNT read after the clear");

      // read again later
      env.wait_cycles(10);
      late_s = env.sys.cycle + 4;
      place(env, new_op(0, DISCARD_ADDR, 0), late_s, late_op);
      wait_done(env, late_op, late_s, "DISCARD_CNT read later");

      // Expect an increment in A to count after the clear, and one in A + 1 to show from A + 2.
      want_now  = (h == a) ? 32'd1 : 32'd0;
      want_late = (h >= a) ? 32'd1 : 32'd0;
      expect_value({"DISCARD_CNT in cycle A+1, increment in cycle ", relative("A", h - a)},
                   read_op.rdata, 32'hffff, want_now);
      expect_value({"DISCARD_CNT later, increment in cycle ", relative("A", h - a)}, late_op.rdata,
                   32'hffff, want_late);

      // pass the count on
      env.hdr.n_discard = int'(want_late);
      env.wait_cycles(20);
    end
  endtask
endclass

// race a saturated clear
class oui_test_race_clear_sat extends oui_test_race;
  localparam int CNT_MAX = 65535;
  localparam int BATCH = 200;

  function new();
    super.new("race_clear_sat");
  endfunction

  virtual function void configure(oui_env env);
    quiet_start(env, 24000);
  endfunction

  // saturate the counter
  task saturate(oui_env env);
    oui_apb_op op;
    longint s;
    for (int sent = 0; sent < CNT_MAX + 100 && !env.wd.fired; sent += BATCH) begin
      longint first;
      first = env.sys.cycle + 4;
      for (int i = 0; i < BATCH; i++) env.hdr.stray_return(first + i);
      env.wait_cycles(BATCH + 4);
    end

    // check the count saturated
    env.wait_cycles(8);
    s = env.sys.cycle + 4;
    place(env, new_op(0, DISCARD_ADDR, 0), s, op);
    wait_done(env, op, s, "DISCARD_CNT read after saturation");
    expect_value($sformatf("DISCARD_CNT after %0d discards", env.hdr.n_discard), op.rdata, 32'hffff,
                 CNT_MAX);
  endtask

  virtual task body(oui_env env);
    calibrate(env);
    for (int offset = -1; offset <= 1; offset++) begin
      oui_apb_op clear_op;
      oui_apb_op read_op;
      oui_apb_op late_op;
      longint a;
      longint h;
      longint late_s;

      saturate(env);

      // clear in a, read in a + 1
      a = env.sys.cycle + 40;
      h = a + offset;
      env.hdr.stray_return(h);
      place(env, new_op(1, CNT_CLEAR_ADDR, CLEAR_DISCARD), a - 1, clear_op);
      read_op = env.apb.read(DISCARD_ADDR);
      wait_done(env, clear_op, a - 1, "CNT_CLEAR write");
      wait_done(env, read_op, a + 1, "DISCARD_CNT read after the clear");

      // read again later
      env.wait_cycles(10);
      late_s = env.sys.cycle + 4;
      place(env, new_op(0, DISCARD_ADDR, 0), late_s, late_op);
      wait_done(env, late_op, late_s, "DISCARD_CNT read later");

      // Expect an increment in A to count after the clear of the saturated counter.
      expect_value(
          {"saturated DISCARD_CNT in cycle A+1, increment in cycle ", relative("A", h - a)},
          read_op.rdata, 32'hffff, (h == a) ? 32'd1 : 32'd0);
      expect_value({"saturated DISCARD_CNT later, increment in cycle ", relative("A", h - a)},
                   late_op.rdata, 32'hffff, (h >= a) ? 32'd1 : 32'd0);

      // pass the count on
      env.hdr.n_discard = (h >= a) ? 1 : 0;
      env.wait_cycles(20);
    end
  endtask
endclass
