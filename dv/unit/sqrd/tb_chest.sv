// oui_chest unit testbench

`timescale 1ns / 1ps

module tb_chest;

  import oui_pkg::*;
  import oui_ready_order_pkg::*;

  localparam int H_RD_LAT = oui_chest_pkg::H_RD_LAT;
  localparam int MAX_PASSES = 8;
  localparam int ENTRIES = 2 * H_COLS * NUM_ANT;

  logic                         clk;
  logic                         rst_n;
  logic                         tone_valid;
  tone_beat_t                   tone;
  logic                         fine_valid;
  logic signed [   ANGLE_W-1:0] fine_angle;
  logic                         train_valid;
  train_done_t                  train;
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
  logic                         pil_valid;
  pilot_h_t                     pil;

  // expected results
  int                           exp_pass      [                 MAX_PASSES] [          8];
  int                           exp_h         [                 MAX_PASSES] [   MAX_USED] [ENTRIES];
  int                           exp_sigma     [                 MAX_PASSES] [          3];
  int                           exp_pil       [2 * MAX_PASSES * MAX_PILOTS] [4 + ENTRIES];
  int                           n_exp_pass;
  int                           n_exp_sigma;
  int                           n_exp_pil;

  // reader state
  int                           pass_no;
  int                           reads_done;
  int                           words_checked;
  int                           next_read;
  int                           gap;
  logic                         reading;
  logic                         rd_bw40;
  logic                         rd_smooth;
  int                           rd_pipe_tone  [                 1:H_RD_LAT];
  logic                         rd_pipe_v     [                 1:H_RD_LAT];
  int                           sigma_seen;
  int                           pil_seen;
  int                           errors = 0;
  int                           cycle = 0;

  oui_chest u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tone_valid  (tone_valid),
      .i_tone        (tone),
      .i_fine_valid  (fine_valid),
      .i_fine_angle  (fine_angle),
      .i_train_valid (train_valid),
      .i_train       (train),
      .o_pass_valid  (pass_valid),
      .o_pass        (pass),
      .o_pass_mtf    (pass_mtf),
      .o_pass_expo   (pass_expo),
      .o_pass_bw40   (pass_bw40),
      .o_pass_smooth (pass_smooth),
      .o_ready_cnt   (ready_cnt),
      .i_h_rd_en     (h_rd_en),
      .i_h_rd_tone   (h_rd_tone),
      .o_h_rd_data   (h_rd_data),
      .o_sigma2_valid(sigma2_valid),
      .o_sigma2      (sigma2),
      .o_sigma2_expo (sigma2_expo),
      .o_sigma2_floor(sigma2_floor),
      .o_pil_valid   (pil_valid),
      .o_pil         (pil)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // report a failed check
  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // pick entry e of an H word
  function automatic int entry(h_word_t w, int e);
    int s;
    int a;
    s = e / (2 * NUM_ANT);
    a = (e / 2) % NUM_ANT;
    return (e % 2 == 0) ? int'(w[s][a].re) : int'(w[s][a].im);
  endfunction

  // give tone n of the ready order
  function automatic logic [USED_IDX_W-1:0] order(logic bw40, logic smooth, int n);
    if (bw40) return smooth ? READY_40_SM[n] : READY_40[n];
    return smooth ? READY_20_SM[n] : READY_20[n];
  endfunction

  // read the store like oui_sqrd, one tone every four cycles in ready order
  assign h_rd_en   = reading && (gap == 0) && (next_read < int'(ready_cnt));
  assign h_rd_tone = order(rd_bw40, rd_smooth, next_read);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reading   <= 1'b0;
      gap       <= 0;
      next_read <= 0;
      for (int i = 1; i <= H_RD_LAT; i++) rd_pipe_v[i] <= 1'b0;
    end else begin
      // check a new pass against the model
      if (gap > 0) gap <= gap - 1;
      if (pass_valid) begin
        if (pass_no >= n_exp_pass) fail("more passes than expected");
        else begin
          $display(
              "tb_chest: pass %0d mtf=%0d tag=%0d shift=%0d nss_m1=%0d bank=%0d expo=%0d bw40=%0d smooth=%0d",
              pass_no, pass_mtf, pass.tag, pass.n_ltf_log2, pass.nss_m1, pass.qr_bank, pass_expo,
              pass_bw40, pass_smooth);
          if (int'(pass_mtf) != exp_pass[pass_no][0] || int'(pass.tag) != exp_pass[pass_no][1] ||
              int'(pass.n_ltf_log2) != exp_pass[pass_no][2] || int'(pass.nss_m1) != exp_pass[pass_no][3] ||
              int'(pass.qr_bank) != exp_pass[pass_no][4] || int'(pass_expo) != exp_pass[pass_no][5] ||
              int'(pass_bw40) != exp_pass[pass_no][6] || int'(pass_smooth) != exp_pass[pass_no][7])
            fail($sformatf("pass %0d fields differ from the model", pass_no));
          if (reading && next_read != (exp_pass[pass_no-1][6] ? USED_40 : USED_20))
            fail("a pass began before the previous one was read");
        end
        reading   <= 1'b1;
        next_read <= 0;
        gap       <= 0;
        rd_bw40   <= pass_bw40;
        rd_smooth <= pass_smooth;
        pass_no   <= pass_no + 1;
      end else if (h_rd_en) begin
        next_read <= next_read + 1;
        gap       <= 3;
      end

      // delay the request by the store latency
      rd_pipe_v[1]    <= h_rd_en;
      rd_pipe_tone[1] <= int'(h_rd_tone);
      for (int i = 2; i <= H_RD_LAT; i++) begin
        rd_pipe_v[i]    <= rd_pipe_v[i-1];
        rd_pipe_tone[i] <= rd_pipe_tone[i-1];
      end
    end
  end

  // compare returned words with the model
  always @(posedge clk) begin
    if (rst_n && rd_pipe_v[H_RD_LAT]) begin
      int u;
      u = rd_pipe_tone[H_RD_LAT];
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry(h_rd_data, e) != exp_h[pass_no-1][u][e]) begin
          fail($sformatf(
               "pass %0d tone %0d entry %0d: got %0d, model %0d",
               pass_no - 1,
               u,
               e,
               entry(
                   h_rd_data, e
               ),
               exp_h[pass_no-1][u][e]
               ));
          break;
        end
      end
      words_checked <= words_checked + 1;
    end
  end

  // check the noise variance and pilot entries
  always @(posedge clk) begin
    if (rst_n && sigma2_valid) begin
      $display("tb_chest: sigma2 %0d expo %0d floor %0d", sigma2, sigma2_expo, sigma2_floor);
      if (sigma_seen >= n_exp_sigma) fail("unexpected sigma2");
      else if (sigma2 != 32'(exp_sigma[sigma_seen][0]) || int'(sigma2_expo) != exp_sigma[sigma_seen][1] ||
               int'(sigma2_floor) != exp_sigma[sigma_seen][2])
        fail($sformatf(
             "sigma2 %0d/%0d/%0d, model %0d/%0d/%0d",
             sigma2,
             sigma2_expo,
             sigma2_floor,
             exp_sigma[sigma_seen][0],
             exp_sigma[sigma_seen][1],
             exp_sigma[sigma_seen][2]
             ));
      sigma_seen <= sigma_seen + 1;
    end
    if (rst_n && pil_valid) begin
      if (pil_seen >= n_exp_pil) fail("unexpected pilot entry");
      else begin
        if (int'(pil.mtf) != exp_pil[pil_seen][0] || int'(pil.tag) != exp_pil[pil_seen][1] ||
            int'(pil.pilot) != exp_pil[pil_seen][2] || int'(pil.expo) != exp_pil[pil_seen][3])
          fail($sformatf("pilot %0d fields differ", pil_seen));
        for (int e = 0; e < ENTRIES; e++) begin
          if (entry(pil.h, e) != exp_pil[pil_seen][4+e]) begin
            fail($sformatf(
                 "pilot %0d entry %0d: got %0d, model %0d",
                 pil_seen,
                 e,
                 entry(
                     pil.h, e
                 ),
                 exp_pil[pil_seen][4+e]
                 ));
            break;
          end
        end
      end
      pil_seen <= pil_seen + 1;
    end
  end

  // wait n cycles
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // load the model's expected results
  task automatic load_expected(string path);
    int fd;
    string line;
    string kind;
    int v[40];
    int pass_h;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      code = $sscanf(line, "%s", kind);
      if (kind == "P") begin
        code = $sscanf(line, "%s %d %d %d %d %d %d %d %d", kind, v[0], v[1], v[2], v[3], v[4], v[5],
                       v[6], v[7]);
        for (int i = 0; i < 8; i++) exp_pass[n_exp_pass][i] = v[i];
        n_exp_pass++;
      end else if (kind == "S") begin
        code = $sscanf(line, "%s %d %d %d", kind, v[0], v[1], v[2]);
        for (int i = 0; i < 3; i++) exp_sigma[n_exp_sigma][i] = v[i];
        n_exp_sigma++;
      end else if (kind == "H" || kind == "L") begin
        int pos;
        int hdr;
        hdr = (kind == "H") ? 2 : 4;
        pos = 2;
        for (int i = 0; i < hdr + ENTRIES; i++) begin
          while (pos < line.len() && line[pos] == " ") pos++;
          v[i] = line.substr(pos, line.len() - 1).atoi();
          while (pos < line.len() && line[pos] != " " && line[pos] != "\n") pos++;
        end
        if (kind == "H") begin
          pass_h = v[0];
          for (int e = 0; e < ENTRIES; e++) exp_h[pass_h][v[1]][e] = v[2+e];
        end else begin
          for (int i = 0; i < 4 + ENTRIES; i++) exp_pil[n_exp_pil][i] = v[i];
          n_exp_pil++;
        end
      end
    end
    $fclose(fd);
    $display("tb_chest: expecting %0d passes, %0d noise values, %0d pilot entries", n_exp_pass,
             n_exp_sigma, n_exp_pil);
  endtask

  // play the stimulus records
  task automatic play(string path);
    int fd;
    string line;
    string kind;
    int v[32];
    int code;
    int beats;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    beats = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      code = $sscanf(line, "%s", kind);
      if (kind == "B") begin
        // drive a tone beat
        code = $sscanf(
            line,
            "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            kind,
            v[0],
            v[1],
            v[2],
            v[3],
            v[4],
            v[5],
            v[6],
            v[7],
            v[8],
            v[9],
            v[10],
            v[11],
            v[12],
            v[13],
            v[14],
            v[15],
            v[16],
            v[17],
            v[18]
        );
        if (code != 20) fail($sformatf("bad beat record: %s", line));
        tone = '0;
        tone.desc.kind = v[0] ? SYM_MTF : SYM_LTF;
        tone.desc.idx = SYM_IDX_W'(v[1]);
        tone.desc.ctx.bw40 = v[2][0];
        tone.desc.ctx.smooth = v[3][0];
        tone.desc.ctx.sigma2_floor = FLOOR_W'(v[4]);
        tone.desc.ctx.tag = TAG_W'(v[5]);
        tone.desc.qr_bank = v[6][0];
        tone.expo = EXP_W'(v[7]);
        tone.bin = BIN_W'(v[8]);
        tone.first = v[9][0];
        tone.last = v[10][0];
        for (int a = 0; a < NUM_ANT; a++) begin
          tone.data[a].re = TONE_W'(v[11+2*a]);
          tone.data[a].im = TONE_W'(v[12+2*a]);
        end
        tone_valid = 1'b1;
        tick();
        tone_valid = 1'b0;
        tick(3);
        beats++;
      end else if (kind == "F") begin
        // drive the fine angle
        code = $sscanf(line, "%s %d", kind, v[0]);
        fine_angle = ANGLE_W'(v[0]);
        fine_valid = 1'b1;
        tick();
        fine_valid = 1'b0;
      end else if (kind == "T") begin
        // signal training complete
        code = $sscanf(line, "%s %d %d %d %d", kind, v[0], v[1], v[2], v[3]);
        train = '{
            tag: TAG_W'(v[3]),
            n_ltf_log2: 2'(v[0]),
            nss_m1: NSS_W'(v[1]),
            qr_bank: v[2][0]
        };
        train_valid = 1'b1;
        tick();
        train_valid = 1'b0;
      end else if (kind == "R") begin
        // reset and check the outputs clear
        code  = $sscanf(line, "%s %d", kind, v[0]);
        rst_n = 1'b0;
        tick(v[0]);
        if (pass_valid || sigma2_valid || pil_valid || ready_cnt != '0)
          fail("outputs not cleared in reset");
        rst_n = 1'b1;
        $display("tb_chest: reset for %0d cycles", v[0]);
      end else if (kind == "G") begin
        // idle
        code = $sscanf(line, "%s %d", kind, v[0]);
        tick(v[0]);
      end
    end
    $fclose(fd);
    $display("tb_chest: played %0d beats", beats);
  endtask

  initial begin
    string stimulus;
    string expected;

    // read the file names
    if (!$value$plusargs("stim=%s", stimulus)) stimulus = "stim.txt";
    if (!$value$plusargs("exp=%s", expected)) expected = "exp.txt";

    // hold the inputs in reset
    rst_n = 1'b0;
    tone_valid = 1'b0;
    tone = '0;
    fine_valid = 1'b0;
    fine_angle = '0;
    train_valid = 1'b0;
    train = '0;
    pass_no = 0;
    words_checked = 0;
    sigma_seen = 0;
    pil_seen = 0;
    n_exp_pass = 0;
    n_exp_sigma = 0;
    n_exp_pil = 0;

    // load, play and check
    load_expected(expected);
    tick(4);
    rst_n = 1'b1;
    tick(2);
    play(stimulus);
    tick(200);
    $display("tb_chest: %0d passes, %0d words, %0d noise values, %0d pilot entries checked",
             pass_no, words_checked, sigma_seen, pil_seen);
    if (pass_no != n_exp_pass || sigma_seen != n_exp_sigma || pil_seen != n_exp_pil)
      fail("missing passes, noise values or pilot entries");
    if (words_checked == 0) fail("nothing was checked");
    if (errors == 0) $display("PASS tb_chest %s", stimulus);
    else $display("FAIL tb_chest %s: %0d errors", stimulus, errors);
    $finish;
  end

endmodule
