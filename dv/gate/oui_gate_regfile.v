// Register-file macro models

module oui_gate_regfile #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input               rclk,
    input               ren_in,
    input  [ADDR_W-1:0] raddr_in,
    output [ WIDTH-1:0] rdata_out,
    input               wclk,
    input               wen_in,
    input  [ADDR_W-1:0] waddr_in,
    input  [ WIDTH-1:0] wdata_in,
    input  [ WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem_r   [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_r;

  // Start every word and the read register at random values under +random_start=<seed>,
  // drawn from the seed and the instance path, and at X without it
  initial begin : power_up
    integer seed, hash;
    string path;
    if ($value$plusargs("random_start=%d", seed)) begin
      path = $sformatf("%m");
      hash = seed;
      for (int i = 0; i < path.len(); i++) hash = hash * 31 + path[i];
      for (int word = 0; word < DEPTH; word++)
        for (int b = 0; b < WIDTH; b++) mem_r[word][b] = $random(hash);
      for (int b = 0; b < WIDTH; b++) rdata_r[b] = $random(hash);
    end
  end

  // Read one cycle after the address, holding the word between reads
  always @(posedge rclk) begin
    if (ren_in) rdata_r <= mem_r[raddr_in];
  end

  // Write the masked bits. A read of the same address on the same edge
  // returns the old word, because both ports update after the edge.
  always @(posedge wclk) begin
    if (wen_in) mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  assign rdata_out = rdata_r;

endmodule

module fakeregfile_128x64 (
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  oui_gate_regfile #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_64x64 (
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  oui_gate_regfile #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_32x46 (
    input         rclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in
);

  oui_gate_regfile #(
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
