// Gate-level reset check

`timescale 1ps / 1ps

module oui_gate_reset_tb;

  import oui_pkg::*;

  localparam time CLK_PERIOD = 2500ps;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 64;
  localparam int CONTROLS = 7;

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic [   NUM_ANT-1:0][2*SMP_W-1:0] smp_data = '0;
  logic                               gain_lock;
  logic                               llr_tvalid;
  logic                               llr_tlast;
  logic                               hdr_ready;
  logic                               apb_pready;
  logic                               apb_pslverr;
  logic                               irq;
  logic [  CONTROLS-1:0]              controls;
  int                                 errors = 0;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // Drive every input from time zero, with the stream and APB idle. The data
  // outputs are left open, because the netlist is cut to the control outputs.
  oui_rx u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_smp_valid  (1'b0),
      .i_smp_data   (smp_data),
      .o_gain_lock  (gain_lock),
      .o_llr_tvalid (llr_tvalid),
      .i_llr_tready (1'b1),
      .o_llr_tlast  (llr_tlast),
      .i_hdr_valid  (1'b0),
      .o_hdr_ready  (hdr_ready),
      .i_hdr_tag    ({TAG_W{1'b0}}),
      .i_hdr_ok     (1'b0),
      .i_hdr_nss    (3'd0),
      .i_hdr_mod    (2'd0),
      .i_hdr_len    ({LEN_W{1'b0}}),
      .i_apb_psel   (1'b0),
      .i_apb_penable(1'b0),
      .i_apb_pwrite (1'b0),
      .i_apb_paddr  (12'd0),
      .i_apb_pwdata (32'd0),
      .i_apb_pstrb  (4'd0),
      .i_apb_pprot  (3'd0),
      .o_apb_pready (apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_irq        (irq)
  );

  assign controls = {gain_lock, llr_tvalid, llr_tlast, hdr_ready, apb_pready, apb_pslverr, irq};

  // Report one cycle of the control outputs, counting unknown values
  task automatic check_controls(input string phase, input int cycle);
    if ($isunknown(controls)) begin
      errors++;
      $display("cycle %0d %0s: unknown control output", cycle, phase);
      $display("  o_gain_lock %b o_llr_tvalid %b o_llr_tlast %b o_hdr_ready %b", gain_lock,
               llr_tvalid, llr_tlast, hdr_ready);
      $display("  o_apb_pready %b o_apb_pslverr %b o_irq %b", apb_pready, apb_pslverr, irq);
    end
  endtask

  initial begin
    $display("reset held low for %0d cycles from an unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);

    // Check the last reset cycle, then release on the falling edge
    @(negedge clk);
    check_controls("in reset", RESET_CYCLES);
    rst_n = 1'b1;
    $display("reset released, checking %0d cycles", CHECK_CYCLES);

    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls("after reset", RESET_CYCLES + cycle);
    end

    $display("controls after reset: %b (gain_lock tvalid tlast hdr_ready pready pslverr irq)",
             controls);
    if (errors == 0) $display("GATE RESET: PASS");
    else $display("GATE RESET: FAIL (%0d cycles with an unknown control output)", errors);
    $finish;
  end

endmodule
