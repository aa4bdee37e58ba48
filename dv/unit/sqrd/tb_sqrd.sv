// oui_sqrd unit testbench

`timescale 1ns / 1ps

module tb_sqrd;

  import oui_pkg::*;
  import oui_sqrd_pkg::*;
  import oui_ready_order_pkg::*;

  localparam int H_RD_LAT = oui_chest_pkg::H_RD_LAT;
  localparam real Q_SCALE = 16384.0;
  localparam int SORTED_FIELDS = MAX_STREAMS * (2 * NUM_ANT + 4) + 2 * NUM_R_OFF;

  logic                         clk;
  logic                         rst_n;
  logic                         pass_valid;
  train_done_t                  pass;
  logic                         pass_mtf;
  logic        [     EXP_W-1:0] pass_expo;
  logic                         pass_bw40;
  logic                         pass_smooth;
  logic        [  USED_IDX_W:0] ready_cnt;
  logic                         h_rd_en;
  logic        [USED_IDX_W-1:0] h_rd_tone;
  h_word_t                      h_rd_data;
  logic                         sigma2_valid;
  logic        [          31:0] sigma2;
  logic        [     EXP_W-1:0] sigma2_expo;
  logic        [   FLOOR_W-1:0] sigma2_floor;
  logic        [  QR_BANKS-1:0] bank_busy;
  logic        [     TAG_W-1:0] busy_tag;
  bank_hold_t                   tb_hold;
  bank_hold_t                   det_hold;
  logic                         qr_rd_en;
  logic                         qr_rd_bank;
  logic        [USED_IDX_W-1:0] qr_rd_tone;
  qr_word_t                     qr_rd_data;
  logic        [  QR_BANKS-1:0] qr_ready;
  qr_info_t    [  QR_BANKS-1:0] qr_info;
  logic                         qr_done;

  // reciprocal square root under direct test
  logic                         rs_valid_in;
  logic        [    RS_X_W-1:0] rs_x;
  logic                         rs_valid;
  logic        [    RS_X_W-1:0] rs_tag;
  logic        [    RS_M_W-1:0] rs_m;
  logic        [    RS_J_W-1:0] rs_j;
  logic        [    RS_Y_W-1:0] rs_y;

  // testbench state
  h_word_t                      hstore       [  MAX_USED];
  logic        [USED_IDX_W-1:0] rd_pipe      [1:H_RD_LAT];
  int                           errors = 0;
  int                           checks;
  int                           reads_seen;
  int                           cycle;
  int unsigned                  seed;
  string                        scenario;
  real                          worst_q;
  real                          worst_r;
  real                          worst_snr;
  real                          worst_rs;
  logic                         cur_bw40;
  logic                         cur_smooth;
  logic                         busy_now;
  logic        [          31:0] last_s2;
  logic        [   FLOOR_W-1:0] last_floor;
  int                           last_sexpo;

  // hold each bank by a symbol of another packet
  assign tb_hold  = '{valid: bank_busy[0], bank: 1'b0, tag: busy_tag};
  assign det_hold = '{valid: bank_busy[1], bank: 1'b1, tag: busy_tag};

  oui_sqrd u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_pass_valid  (pass_valid),
      .i_pass        (pass),
      .i_pass_mtf    (pass_mtf),
      .i_pass_expo   (pass_expo),
      .i_pass_bw40   (pass_bw40),
      .i_pass_smooth (pass_smooth),
      .i_ready_cnt   (ready_cnt),
      .o_h_rd_en     (h_rd_en),
      .o_h_rd_tone   (h_rd_tone),
      .i_h_rd_data   (h_rd_data),
      .i_sigma2_valid(sigma2_valid),
      .i_sigma2      (sigma2),
      .i_sigma2_expo (sigma2_expo),
      .i_sigma2_floor(sigma2_floor),
      .i_tb_hold     (tb_hold),
      .i_det_hold    (det_hold),
      .i_qr_rd_en    (qr_rd_en),
      .i_qr_rd_bank  (qr_rd_bank),
      .i_qr_rd_tone  (qr_rd_tone),
      .o_qr_rd_data  (qr_rd_data),
      .o_qr_ready    (qr_ready),
      .o_qr_info     (qr_info),
      .o_qr_done     (qr_done)
  );

  oui_sqrd_rsqrt #(
      .TAG_W(RS_X_W)
  ) u_rsqrt (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(rs_valid_in),
      .i_tag  (rs_x),
      .i_x    (rs_x),
      .o_valid(rs_valid),
      .o_tag  (rs_tag),
      .o_m    (rs_m),
      .o_j    (rs_j),
      .o_y    (rs_y)
  );

  // generate the clock and count cycles
  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // model the H store with the read latency of oui_chest
  always @(posedge clk) begin
    rd_pipe[1] <= h_rd_tone;
    for (int i = 2; i <= H_RD_LAT; i++) rd_pipe[i] <= rd_pipe[i-1];
  end

  assign h_rd_data = hstore[rd_pipe[H_RD_LAT]];

  // check every H read against the ready order
  always @(posedge clk) begin
    if (rst_n && h_rd_en) begin
      logic [USED_IDX_W-1:0] want;
      want = cur_bw40 ? (cur_smooth ? READY_40_SM[reads_seen] : READY_40[reads_seen])
                      : (cur_smooth ? READY_20_SM[reads_seen] : READY_20[reads_seen]);
      if (busy_now) fail("read while the bank is busy");
      if (h_rd_tone != want)
        fail($sformatf("read %0d of tone %0d, ready order says %0d", reads_seen, h_rd_tone, want));
      if (reads_seen >= int'(ready_cnt))
        fail($sformatf("read %0d before it was ready (%0d)", reads_seen, ready_cnt));
      reads_seen <= reads_seen + 1;
    end
  end

  // check rsqrt results against double precision
  always @(posedge clk) begin
    if (rst_n && rs_valid) check_rsqrt(rs_tag, rs_m, rs_j, rs_y);
  end

  // report a failed check
  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // give 2 to the power e
  function automatic real pow2(int e);
    return (e >= 0) ? real'(longint'(1) << e) : 1.0 / real'(longint'(1) << (-e));
  endfunction

  // check one rsqrt result
  function automatic void check_rsqrt(logic [RS_X_W-1:0] x, logic [RS_M_W-1:0] m,
                                      logic [RS_J_W-1:0] j, logic [RS_Y_W-1:0] y);
    real got;
    real err;
    got = real'(y) * pow2(-15 - int'(j)) * $sqrt(real'(x));
    err = (got > 1.0) ? got - 1.0 : 1.0 - got;
    checks++;
    if (err > worst_rs) worst_rs = err;
    if (err > pow2(-13)) fail($sformatf("rsqrt x=%0d y=%0d j=%0d rel error %g", x, y, j, err));
    if (m < 16'h4000) fail($sformatf("rsqrt x=%0d normalized m=%0d below 2^14", x, m));
  endfunction

  // draw a random channel entry at a level
  function automatic logic signed [H_W-1:0] rand_h(int level);
    int v;
    v = $signed($urandom) >>> (31 - level);
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return H_W'(v);
  endfunction

  // fill the H store with random channels
  task automatic fill_store(int kind);
    for (int u = 0; u < MAX_USED; u++) begin
      int level;
      level = (kind == 0) ? 15 : (kind == 1) ? 8 + ($urandom % 8) : 2 + ($urandom % 14);
      hstore[u] = '0;
      for (int a = 0; a < NUM_ANT; a++) begin
        hstore[u][0][a].re = rand_h(level);
        hstore[u][0][a].im = rand_h(level);
        for (int s = 1; s < H_COLS; s++) begin
          hstore[u][s][a].re = rand_h(14);
          hstore[u][s][a].im = rand_h(14);
        end
      end
      // add corner tones (zero, full scale, a single antenna)
      if (u == 3) hstore[u][0] = '0;
      if (u == 7)
        for (int a = 0; a < NUM_ANT; a++) hstore[u][0][a] = '{re: -16'sd32768, im: -16'sd32768};
      if (u == 11) begin
        hstore[u][0] = '0;
        hstore[u][0][2].re = 16'sd1;
      end
      if (u == 13) begin
        hstore[u][0] = '0;
        hstore[u][0][1].im = -16'sd32768;
      end
    end
  endtask

  // wait n cycles
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // run one pass and check it word by word
  task automatic run_pass(logic mtf, logic bw40, logic smooth, logic bank, int hexpo, int sexpo,
                          logic [31:0] s2, logic [FLOOR_W-1:0] floor_v, int busy_cycles,
                          int sigma_delay, int ready_step, int nss_m1 = 0);
    int used;
    int t0;
    logic [TAG_W-1:0] tag;
    logic was_ready_other;
    real s2_eff;

    used = bw40 ? USED_40 : USED_20;
    tag = TAG_W'($urandom);
    busy_tag = tag + TAG_W'(1);
    was_ready_other = qr_ready[!bank];
    $display(
        "tb_sqrd: pass mtf=%0d bw40=%0d smooth=%0d bank=%0d hexpo=%0d sexpo=%0d sigma2=%0d floor=%0d busy=%0d",
        mtf, bw40, smooth, bank, hexpo, sexpo, s2, floor_v, busy_cycles);

    // request the pass with the bank held busy
    cur_bw40 = bw40;
    cur_smooth = smooth;
    reads_seen = 0;
    bank_busy[bank] = (busy_cycles > 0);
    busy_now = (busy_cycles > 0);
    pass_valid = 1'b1;
    pass = '{tag: tag, n_ltf_log2: mtf ? 2'd2 : 2'd1, nss_m1: NSS_W'(nss_m1), qr_bank: bank};
    pass_mtf = mtf;
    pass_expo = EXP_W'(hexpo);
    pass_bw40 = bw40;
    pass_smooth = smooth;
    // Offer every tone of a header pass before sigma^2, so an early start would show.
    ready_cnt = mtf ? '0 : (USED_IDX_W + 1)'(used);
    tick();
    pass_valid = 1'b0;

    // send the noise variance of a header pass later
    if (!mtf) begin
      tick(sigma_delay);
      if (reads_seen != 0) fail("header pass read before sigma^2 arrived");
      sigma2 = s2;
      sigma2_expo = EXP_W'(sexpo);
      sigma2_floor = floor_v;
      last_s2 = s2;
      last_floor = floor_v;
      last_sexpo = sexpo;
      sigma2_valid = 1'b1;
      tick();
      sigma2_valid = 1'b0;
    end

    // check the pass waits while the bank is busy
    t0 = cycle;
    while (cycle - t0 < busy_cycles) begin
      if (u_dut.state_r != 2'd1) fail("pass began on a busy bank");
      tick();
    end
    bank_busy[bank] = 1'b0;
    busy_now = 1'b0;

    // release tones in ready order, checking every read
    t0 = cycle;
    while (!qr_done) begin
      if ((cycle - t0) % ready_step == 0 && ready_cnt < (USED_IDX_W + 1)'(used)) ready_cnt++;
      if (qr_ready[bank] && reads_seen > 0) fail("bank ready during its pass");
      if (cycle - t0 > 20000) begin
        fail("pass did not complete");
        break;
      end
      tick();
    end

    // check the reads, the done pulse and the ready flags
    if (reads_seen != used) fail($sformatf("pass read %0d tones, expected %0d", reads_seen, used));
    if (!qr_ready[bank]) fail("ready did not rise with o_qr_done");
    tick();
    if (qr_done) fail("o_qr_done longer than one cycle");
    if (qr_ready[!bank] != was_ready_other) fail("the other bank changed its ready flag");

    // check the pass information
    if (qr_info[bank].tag != tag || qr_info[bank].mtf != mtf || qr_info[bank].nss_m1 != NSS_W'(nss_m1) ||
        qr_info[bank].h_expo != EXP_W'(hexpo))
      fail("qr_info fields do not match the pass");

    // Read every tone back and compare it with double precision. A data pass uses the noise
    // variance of its packet's header pass.
    s2_eff = real'(last_s2);
    if (real'(last_floor) * 16.0 > s2_eff) s2_eff = real'(last_floor) * 16.0;
    if (s2_eff < 1.0) s2_eff = 1.0;
    s2_eff = s2_eff / 16.0 * pow2(2 * (last_sexpo - hexpo));
    for (int u = 0; u < used; u++) begin
      qr_rd_en   = 1'b1;
      qr_rd_bank = bank;
      qr_rd_tone = USED_IDX_W'(u);
      tick();
      qr_rd_en = 1'b0;
      tick();
      if (nss_m1 == 0) check_word(u, qr_rd_data, qr_info[bank].snr_shift, s2_eff);
      else check_sorted(u, qr_rd_data, qr_info[bank].snr_shift);
    end
  endtask

  // check a one-stream word against double precision
  task automatic check_word(int u, qr_word_t w, logic signed [SNR_SHIFT_W-1:0] shift, real s2_eff);
    real n2;
    real norm;
    real qn;
    real err;
    real r_true;
    real w_true;
    real w_got;

    // sum the column energy
    n2 = 0.0;
    for (int a = 0; a < NUM_ANT; a++) begin
      n2 += real'(hstore[u][0][a].re) ** 2 + real'(hstore[u][0][a].im) ** 2;
    end
    norm = $sqrt(n2);
    checks++;

    // check R is real and positive and the other layers are empty
    if (w.r_diag[0] == '0) fail($sformatf("tone %0d r_diag is zero", u));
    if (w.r_gain[0] != w.r_diag[0]) fail($sformatf("tone %0d r_gain differs from r_diag", u));
    for (int l = 1; l < MAX_STREAMS; l++) begin
      if (w.r_diag[l] != '0 || w.r_gain[l] != '0 || w.snr[l] != '0)
        fail($sformatf("tone %0d layer %0d not empty", u, l));
      for (int a = 0; a < NUM_ANT; a++)
      if (w.q[l][a] != '0) fail($sformatf("tone %0d q[%0d] not zero", u, l));
    end
    for (int k = 0; k < NUM_R_OFF; k++)
      if (w.r_off[k] != '0) fail($sformatf("tone %0d r_off not zero", u));
    for (int l = 0; l < MAX_STREAMS; l++) begin
      if (int'(w.order[l]) != l) fail($sformatf("tone %0d order is not the identity", u));
    end

    // compare r with sqrt(n2)
    r_true = (n2 == 0.0) ? 1.0 : norm;
    err = real'(w.r_diag[0]) - r_true;
    if (err < 0) err = -err;
    if (err > worst_r) worst_r = err;
    if (err > 1.0 + pow2(-13) * r_true)
      fail($sformatf("tone %0d r=%0d, sqrt(n2)=%f", u, w.r_diag[0], r_true));

    // compare q with h / ||h|| and check its norm
    if (n2 > 0.0) begin
      qn = 0.0;
      for (int a = 0; a < NUM_ANT; a++) begin
        real qre;
        real qim;
        qre = real'(w.q[0][a].re) / Q_SCALE;
        qim = real'(w.q[0][a].im) / Q_SCALE;
        qn += qre * qre + qim * qim;
        err = qre - real'(hstore[u][0][a].re) / norm;
        if (err < 0) err = -err;
        if (err > worst_q) worst_q = err;
        if (err > pow2(-13)) fail($sformatf("tone %0d antenna %0d q.re error %g", u, a, err));
        err = qim - real'(hstore[u][0][a].im) / norm;
        if (err < 0) err = -err;
        if (err > worst_q) worst_q = err;
        if (err > pow2(-13)) fail($sformatf("tone %0d antenna %0d q.im error %g", u, a, err));
      end
      if (n2 >= 65536.0 && (qn - 1.0 > pow2(-11) || 1.0 - qn > pow2(-11)))
        fail($sformatf("tone %0d |q|^2 = %f", u, qn));
    end else begin
      for (int a = 0; a < NUM_ANT; a++)
      if (w.q[0][a] != '0) fail($sformatf("tone %0d zero column gives q != 0", u));
    end

    // compare snr with r / sigma^2
    w_true = real'(w.r_diag[0]) / s2_eff;
    w_got = real'(w.snr[0]) * pow2(-int'(shift));
    err = w_got - w_true;
    if (err < 0) err = -err;
    if (w.snr[0] >= 16'd256 && w.snr[0] != 16'hffff && err / w_true > worst_snr)
      worst_snr = err / w_true;
    if (w.snr[0] != 16'hffff && err > pow2(-10) * w_true + pow2(-int'(shift)))
      fail($sformatf(
           "tone %0d snr %0d shift %0d gives %g, expected %g", u, w.snr[0], shift, w_got, w_true));
    if (w.snr[0] == 16'hffff && w_true < 65535.0 * pow2(-int'(shift)))
      fail($sformatf("tone %0d snr saturated below full scale", u));
  endtask

  // compare the QR words with the integer model
  int exp_sorted[MAX_USED][SORTED_FIELDS];
  int exp_shift;

  task automatic check_sorted(int u, qr_word_t w, logic signed [SNR_SHIFT_W-1:0] shift);
    int got[SORTED_FIELDS];
    int n;

    // flatten the word in the model's field order
    n = 0;
    for (int l = 0; l < MAX_STREAMS; l++) begin
      for (int a = 0; a < NUM_ANT; a++) begin
        got[n++] = int'(w.q[l][a].re);
        got[n++] = int'(w.q[l][a].im);
      end
    end
    for (int l = 0; l < MAX_STREAMS; l++) got[n++] = int'(w.r_diag[l]);
    for (int l = 0; l < MAX_STREAMS; l++) got[n++] = int'(w.r_gain[l]);
    for (int k = 0; k < NUM_R_OFF; k++) begin
      got[n++] = int'(w.r_off[k].re);
      got[n++] = int'(w.r_off[k].im);
    end
    for (int l = 0; l < MAX_STREAMS; l++) got[n++] = int'(w.order[l]);
    for (int l = 0; l < MAX_STREAMS; l++) got[n++] = int'(w.snr[l]);

    // compare every field
    checks++;
    if (int'(shift) != exp_shift) fail($sformatf("snr_shift %0d, model %0d", shift, exp_shift));
    for (int i = 0; i < SORTED_FIELDS; i++) begin
      if (got[i] != exp_sorted[u][i]) begin
        fail($sformatf("tone %0d field %0d: got %0d, model %0d", u, i, got[i], exp_sorted[u][i]));
        if (u > 0) break;
      end
    end
  endtask

  // load and run a sorted-QR case written by sqrd_model.py
  task automatic run_sorted(string path);
    int fd;
    string line;
    int code;
    int v[8];
    int pos;
    int u;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line[0] == "C") begin
        code = $sscanf(line, "C %d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6],
                       v[7]);
        exp_shift = v[7];
      end else begin
        int vals  [SORTED_FIELDS+1];
        int count;
        count = (line[0] == "H") ? 1 + 2 * H_COLS * NUM_ANT : 1 + SORTED_FIELDS;
        pos   = 2;
        for (int i = 0; i < count; i++) begin
          while (pos < line.len() && line[pos] == " ") pos++;
          vals[i] = line.substr(pos, line.len() - 1).atoi();
          while (pos < line.len() && line[pos] != " " && line[pos] != "\n") pos++;
        end
        u = vals[0];
        if (line[0] == "H") begin
          for (int s = 0; s < H_COLS; s++) begin
            for (int a = 0; a < NUM_ANT; a++) begin
              hstore[u][s][a].re = H_W'(vals[1+2*(s*NUM_ANT+a)]);
              hstore[u][s][a].im = H_W'(vals[2+2*(s*NUM_ANT+a)]);
            end
          end
        end else begin
          for (int i = 0; i < SORTED_FIELDS; i++) exp_sorted[u][i] = vals[1+i];
        end
      end
    end
    $fclose(fd);

    // run the header and data passes
    $display("tb_sqrd: sorted case %s, nss %0d", path, v[4] + 1);
    run_pass(1'b0, v[5][0], v[6][0], 1'b0, v[2], v[2], 32'(v[0]), FLOOR_W'(v[1]), 0, 4, 1);
    run_pass(1'b1, v[5][0], v[6][0], 1'b1, v[3], v[2], 32'(v[0]), FLOOR_W'(v[1]), 0, 0, 2, v[4]);
  endtask

  // drive the reciprocal square root over the whole input range
  task automatic run_rsqrt(int count);
    $display("tb_sqrd: rsqrt on %0d inputs", count);
    for (int i = 0; i < count; i++) begin
      rs_valid_in = 1'b1;
      if (i < 4096) rs_x = RS_X_W'(i + 1);
      else rs_x = RS_X_W'({$urandom, $urandom}) >> ($urandom % RS_X_W);
      if (rs_x == '0) rs_x = RS_X_W'(1);
      if (i == 4096) rs_x = {RS_X_W{1'b1}};
      tick();
    end
    rs_valid_in = 1'b0;
    tick(RS_LAT + 2);
  endtask

  initial begin
    // read the plusargs
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scen=%s", scenario)) scenario = "basic";
    void'($urandom(seed));
    checks = 0;
    cycle = 0;
    reads_seen = 0;
    busy_now = 1'b0;
    cur_bw40 = 1'b0;
    cur_smooth = 1'b0;
    worst_q = 0;
    worst_r = 0;
    worst_snr = 0;
    worst_rs = 0;
    $display("tb_sqrd: scenario %s seed %0d", scenario, seed);

    // hold the inputs in reset
    rst_n = 1'b0;
    pass_valid = 1'b0;
    pass = '0;
    pass_mtf = 1'b0;
    pass_expo = '0;
    pass_bw40 = 1'b0;
    pass_smooth = 1'b0;
    ready_cnt = '0;
    sigma2_valid = 1'b0;
    sigma2 = '0;
    sigma2_expo = '0;
    sigma2_floor = '0;
    bank_busy = '0;
    busy_tag = '0;
    qr_rd_en = 1'b0;
    qr_rd_bank = 1'b0;
    qr_rd_tone = '0;
    rs_valid_in = 1'b0;
    rs_x = '0;
    for (int i = 1; i <= H_RD_LAT; i++) rd_pipe[i] = '0;

    // release the reset
    tick(4);
    rst_n = 1'b1;
    tick(2);
    if (qr_ready != '0) fail("a bank is ready after reset");

    // run the scenario
    case (scenario)
      "rsqrt": run_rsqrt(20000);
      "basic": begin
        fill_store(0);
        run_pass(1'b0, BW40_EN, 1'b0, 1'b0, 9, 9, 32'd4000, 16'd0, 0, 30, 4);
        run_pass(1'b1, BW40_EN, 1'b0, 1'b1, 10, 9, 32'd4000, 16'd0, 0, 0, 4);
      end
      "levels": begin
        for (int k = 0; k < 3; k++) begin
          fill_store(1 + (k % 2));
          run_pass(1'b0, BW40_EN ? 1'($urandom) : 1'b0, 1'($urandom), 1'(k), 4 + k, 4 + k,
                   $urandom >> ($urandom % 32), 16'($urandom % 64), 0, 5 + k, 1 + k);
          run_pass(1'b1, BW40_EN ? 1'($urandom) : 1'b0, 1'($urandom), 1'(k + 1),
                   4 + k + int'($urandom % 4), 4 + k, 32'd0, 16'd0, 0, 0, 2);
        end
      end
      "busy": begin
        fill_store(1);
        run_pass(1'b0, 1'b0, 1'b1, 1'b0, 7, 7, 32'd100, 16'd50, 300, 10, 3);
        bank_busy[1] = 1'b1;
        run_pass(1'b1, 1'b0, 1'b1, 1'b0, 3, 7, 32'd0, 16'd0, 120, 0, 1);
        bank_busy[1] = 1'b0;
        run_pass(1'b1, 1'b0, 1'b0, 1'b1, 12, 7, 32'd0, 16'd0, 50, 0, 5);
      end
      "floor": begin
        fill_store(2);
        run_pass(1'b0, BW40_EN, 1'b0, 1'b1, 6, 6, 32'd0, 16'd0, 0, 3, 1);
        run_pass(1'b0, BW40_EN, 1'b0, 1'b0, 6, 6, 32'd10, 16'hffff, 0, 3, 1);
        run_pass(1'b0, BW40_EN, 1'b1, 1'b1, 0, 0, 32'hffff_ffff, 16'd0, 0, 3, 1);
      end
      "reset": begin
        // cut a header pass short, then request the next pass in the first cycle after reset
        fill_store(1);
        pass_valid = 1'b1;
        pass = '{tag: 4'd9, n_ltf_log2: 2'd1, nss_m1: '0, qr_bank: 1'b0};
        pass_mtf = 1'b0;
        pass_expo = 4'd5;
        pass_bw40 = BW40_EN;
        pass_smooth = 1'b0;
        cur_bw40 = BW40_EN;
        cur_smooth = 1'b0;
        reads_seen = 0;
        ready_cnt = (USED_IDX_W + 1)'(BW40_EN ? USED_40 : USED_20);
        tick();
        pass_valid = 1'b0;
        sigma2 = 32'd5000;
        sigma2_expo = 4'd5;
        sigma2_floor = 16'd4;
        sigma2_valid = 1'b1;
        tick();
        sigma2_valid = 1'b0;
        tick(80);
        if (reads_seen == 0) fail("the pass to be cut short never started");
        $display("tb_sqrd: reset after %0d reads", reads_seen);
        rst_n = 1'b0;
        tick(3);
        if (qr_ready != '0 || qr_done) fail("bank state not cleared in reset");
        rst_n = 1'b1;
        run_pass(1'b0, BW40_EN, 1'b1, 1'b0, 7, 7, 32'd900, 16'd16, 0, 4, 1);
        run_pass(1'b1, BW40_EN, 1'b0, 1'b1, 8, 7, 32'd0, 16'd0, 0, 0, 3);
      end
      "sorted": begin
        string path;
        if (!$value$plusargs("case=%s", path)) path = "sorted.txt";
        run_sorted(path);
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    // report the run
    tick(10);
    $display(
        "tb_sqrd: %0d checks, worst |q| error %g, worst r error %g, worst snr rel error %g, worst rsqrt rel error %g",
        checks, worst_q, worst_r, worst_snr, worst_rs);
    if (checks == 0) fail("nothing was checked");
    if (errors == 0) $display("PASS tb_sqrd %s seed %0d", scenario, seed);
    else $display("FAIL tb_sqrd %s seed %0d: %0d errors", scenario, seed, errors);
    $finish;
  end

endmodule
