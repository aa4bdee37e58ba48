// Ouidah-RX top-level testbench

`timescale 1ps / 1ps

module oui_tb_top;

  import oui_pkg::*;
  import oui_tb_pkg::*;
  import oui_tests_pkg::*;

  localparam time CLK_PERIOD = 2500ps;

  logic clk;
  logic rst_n;

  // generate the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  oui_sys_if sys (.clk(clk));

  assign rst_n = sys.rst_n;

  always @(posedge clk) sys.cycle <= sys.cycle + 1;

  oui_smp_if smp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  oui_llr_if llr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  oui_hdr_if hdr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  oui_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  oui_probe_if probe (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic irq;

  assign sys.irq = irq;

  oui_rx u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_smp_valid  (smp.valid),
      .i_smp_data   (smp.data),
      .o_gain_lock  (probe.gain_lock),
      .o_llr_tvalid (llr.tvalid),
      .i_llr_tready (llr.tready),
      .o_llr_tdata  (llr.tdata),
      .o_llr_tuser  (llr.tuser),
      .o_llr_tlast  (llr.tlast),
      .i_hdr_valid  (hdr.valid),
      .o_hdr_ready  (hdr.ready),
      .i_hdr_tag    (hdr.tag),
      .i_hdr_ok     (hdr.ok),
      .i_hdr_nss    (hdr.nss),
      .i_hdr_mod    (hdr.modu),
      .i_hdr_len    (hdr.len),
      .i_apb_psel   (apb.psel),
      .i_apb_penable(apb.penable),
      .i_apb_pwrite (apb.pwrite),
      .i_apb_paddr  (apb.paddr),
      .i_apb_pwdata (apb.pwdata),
      .i_apb_pstrb  (apb.pstrb),
      .i_apb_pprot  (apb.pprot),
      .o_apb_prdata (apb.prdata),
      .o_apb_pready (apb.pready),
      .o_apb_pslverr(apb.pslverr),
      .o_irq        (irq)
  );

`ifndef OUI_GATE
  // tap the checkpoint nets
  assign probe.det_valid = u_dut.det_valid;
  assign probe.tim_valid = u_dut.tim_valid;
  assign probe.fine_valid = u_dut.fine_valid;
  assign probe.fine_angle = u_dut.fine_angle;
  assign probe.fail_valid = u_dut.fail_valid;
  assign probe.restart_valid = u_dut.restart_valid;
  assign probe.info = u_dut.sync_info;
  assign probe.nco_load = u_dut.nco_load;
  assign probe.nco_freq = u_dut.nco_freq;
  assign probe.tone_valid = u_dut.tone_valid;
  assign probe.tone = u_dut.tone;
  assign probe.corr_valid = u_dut.corr_valid;
  assign probe.corr = u_dut.corr;
  assign probe.trim_valid = u_dut.trim_valid;
  assign probe.trim_freq = u_dut.trim_freq;
  assign probe.trim_idx = u_dut.trim_idx;
  assign probe.slip_valid = u_dut.slip_valid;
  assign probe.slip = u_dut.slip;
  assign probe.sigma2_valid = u_dut.sigma2_valid;
  assign probe.sigma2 = u_dut.sigma2;
  assign probe.tb_drop = u_dut.tb_drop;
  assign probe.rot_valid = u_dut.rot_valid;
  assign probe.rot_data = u_dut.rot_data;
  assign probe.rot_idx = u_dut.rot_idx;
  assign probe.desc_valid = u_dut.desc_valid;
  assign probe.desc_ready = u_dut.desc_ready;
  assign probe.desc = u_dut.desc;
  assign probe.flush_valid = u_dut.flush_valid;
  assign probe.flush_desc = u_dut.flush_desc;
  assign probe.train_valid = u_dut.train_valid;
  assign probe.train = u_dut.train;
  assign probe.h_pass_valid = u_dut.h_pass_valid;
  assign probe.h_pass = u_dut.h_pass;
  assign probe.h_pass_mtf = u_dut.h_pass_mtf;
  assign probe.h_pass_expo = u_dut.h_pass_expo;
  assign probe.pil_valid = u_dut.pil_valid;
  assign probe.pil = u_dut.pil;
  assign probe.tb_sym_valid = u_dut.tb_sym_valid;
  assign probe.tb_sym_desc = u_dut.tb_sym_desc;
  assign probe.tb_sym_expo = u_dut.tb_sym_expo;
  assign probe.tb_release = u_dut.tb_release;
  assign probe.qr_ready = u_dut.qr_ready;
  assign probe.qr_info = u_dut.qr_info;
  assign probe.qr_done = u_dut.qr_done;
`else
  // A netlist has no internal nets, so the checkpoint strobes are held low. Run it with
  // +no_chk_sync +no_chk_tone +no_chk_corr +no_chk_misc.
  assign probe.det_valid = '0;
  assign probe.tim_valid = '0;
  assign probe.fine_valid = '0;
  assign probe.fail_valid = '0;
  assign probe.restart_valid = '0;
  assign probe.nco_load = '0;
  assign probe.tone_valid = '0;
  assign probe.corr_valid = '0;
  assign probe.trim_valid = '0;
  assign probe.slip_valid = '0;
  assign probe.sigma2_valid = '0;
  assign probe.tb_drop = '0;
  assign probe.rot_valid = '0;
  assign probe.desc_valid = '0;
  assign probe.flush_valid = '0;
  assign probe.train_valid = '0;
  assign probe.h_pass_valid = '0;
  assign probe.pil_valid = '0;
  assign probe.tb_sym_valid = '0;
  assign probe.tb_release = '0;
  assign probe.qr_ready = '0;
  assign probe.qr_done = '0;
`endif

  // Mask the first edge, because it has no past and sees random power-up values.
  logic past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  // check quiet outputs in reset
  a_irq_reset :
  assert property (@(posedge clk) past_valid && $past(!rst_n) |-> !irq)
  else $error("o_irq high in reset");

  a_gain_lock_reset :
  assert property (@(posedge clk) past_valid && $past(!rst_n) |-> !probe.gain_lock)
  else $error("o_gain_lock high in reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({irq, probe.gain_lock}))
  else $error("o_irq or o_gain_lock unknown");

  // run the named test
  initial begin
    oui_env  env;
    oui_test test;

    // seed the generator
    sys.cycle = 0;
    env = new(sys, smp, llr, hdr, apb, probe);
    env.cfg.load_plusargs();
    oui_dpi_pkg::oui_dpi_scn_reset(env.cfg.seed);
    oui_dpi_pkg::oui_dpi_scn_agc(0, 0);
    oui_dpi_pkg::oui_dpi_scn_noise(env.cfg.noise_x100);

    // configure the generator receiver
    oui_dpi_pkg::oui_dpi_scn_cfg(
        env.regs.reset_value[0], env.regs.reset_value[1], env.regs.reset_value[2],
        env.regs.reset_value[3], env.regs.reset_value[4], env.regs.reset_value[5],
        env.regs.reset_value[6], env.regs.reset_value[7], env.regs.reset_value[8],
        env.regs.reset_value[9], env.regs.reset_value[10]);

    // create and run the test
    void'($urandom(env.cfg.seed));
    test = oui_tests_pkg::create(env.cfg.test);
    if (test == null) begin
      $display("TEST %0s SEED %0d: FAIL (no such test)", env.cfg.test, env.cfg.seed);
      $fatal(1, "unknown test");
    end
    oui_log::info($sformatf(
                  "test %0s seed %0d build MAX_STREAMS %0d BW40_EN %0d",
                  test.name,
                  env.cfg.seed,
                  MAX_STREAMS,
                  BW40_EN
                  ));
    test.configure(env);
    env.cfg.load_plusargs();
    env.run(test);

    // print the verdict
    if (oui_log::errors == 0) begin
      $display("TEST %0s SEED %0d: PASS", test.name, env.cfg.seed);
      $finish;
    end else begin
      $display("TEST %0s SEED %0d: FAIL (%0d errors) first: %0s", test.name, env.cfg.seed,
               oui_log::errors, oui_log::first_error);
      $fatal(1, "test failed");
    end
  end

endmodule
