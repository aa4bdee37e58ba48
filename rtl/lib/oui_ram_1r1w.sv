// Two-port RAM wrapper

module oui_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // Behavioural array, mapped to fakeram or fakeregfile tiles by the synthesis script.
  // A read and a write of one address in one cycle return the old word, as the macros do.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // write port
  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem_r[i_wr_addr] <= i_wr_data;
  end

  // read port, one cycle
  always_ff @(posedge i_clk) begin
    if (i_rd_en) rd_data_r <= mem_r[i_rd_addr];
  end

  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  // address range
  a_wr_addr :
  assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH));
  a_rd_addr :
  assert property (@(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH));
`endif

endmodule
