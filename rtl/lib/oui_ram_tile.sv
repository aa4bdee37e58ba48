// Register-file tile

module oui_ram_tile #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // write the whole word
  localparam logic [WIDTH-1:0] FULL_MASK = '1;

  // ASAP7 1R1W register files
  if ((DEPTH == 128) && (WIDTH == 64)) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in (FULL_MASK)
    );
  end else if ((DEPTH == 64) && (WIDTH == 64)) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in (FULL_MASK)
    );
  end else if ((DEPTH == 32) && (WIDTH == 46)) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in (FULL_MASK)
    );
  end else begin : g_no_macro
    $error("oui_ram_tile: no register file of %0d x %0d", DEPTH, WIDTH);
  end

endmodule
