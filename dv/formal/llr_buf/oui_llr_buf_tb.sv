// LLR buffer assertion testbench

module oui_llr_buf_tb;

  localparam int CYCLES = 200_000;

  logic        clk;
  logic        rst_n;
  logic [31:0] exits4;
  logic [31:0] full4;
  logic [31:0] exits6;
  logic [31:0] full6;
  int          resets;

  initial clk = 1'b0;
  always #1 clk = !clk;

  oui_llr_buf_bench #(
      .DEPTH(4)
  ) u_depth4 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_exits      (exits4),
      .o_full_cycles(full4)
  );

  oui_llr_buf_bench #(
      .DEPTH(6)
  ) u_depth6 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_exits      (exits6),
      .o_full_cycles(full6)
  );

  // run with reset pulses under traffic
  initial begin
    void'($urandom(32'd11));
    resets = 0;
    rst_n  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if ($urandom_range(4999) == 0) begin
        rst_n <= 1'b0;
        resets++;
      end else begin
        rst_n <= 1'b1;
      end
      if (cycle % 50_000 == 0) $display("llr_buf: cycle %0d", cycle);
    end
    $display("llr_buf: %0d cycles, %0d resets, depth 4: %0d tracked beats, %0d full cycles",
             CYCLES, resets, exits4, full4);
    $display("llr_buf: depth 6: %0d tracked beats, %0d full cycles", exits6, full6);
    if (exits4 == 0 || full4 == 0 || exits6 == 0 || full6 == 0 || resets == 0)
      $fatal(1, "llr_buf: stimulus did not reach every checked event");
    $display("llr_buf: PASS");
    $finish;
  end

endmodule
