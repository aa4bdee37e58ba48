// FIFO assertion testbench

module oui_fifo_tb;

  localparam int CYCLES = 200_000;

  logic        clk;
  logic        rst_n;
  logic [31:0] exits4;
  logic [31:0] full4;
  logic [31:0] exits3;
  logic [31:0] full3;
  int          resets = 0;

  initial clk = 1'b0;
  always #1 clk = !clk;

  oui_fifo_bench #(
      .DEPTH(4)
  ) u_depth4 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_exits      (exits4),
      .o_full_cycles(full4)
  );

  oui_fifo_bench #(
      .DEPTH(3)
  ) u_depth3 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_exits      (exits3),
      .o_full_cycles(full3)
  );

  // run with reset pulses under traffic
  initial begin
    void'($urandom(32'd7));
    rst_n = 1'b0;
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
      if (cycle % 50_000 == 0) $display("fifo: cycle %0d", cycle);
    end
    $display("fifo: %0d cycles, %0d resets, depth 4: %0d tracked words, %0d full cycles", CYCLES,
             resets, exits4, full4);
    $display("fifo: depth 3: %0d tracked words, %0d full cycles", exits3, full3);
    if (exits4 == 0 || full4 == 0 || exits3 == 0 || full3 == 0 || resets == 0)
      $fatal(1, "fifo: stimulus did not reach every checked event");
    $display("fifo: PASS");
    $finish;
  end

endmodule
