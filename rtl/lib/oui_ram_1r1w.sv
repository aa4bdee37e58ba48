// Two-port RAM wrapper

module oui_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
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

  localparam int FLOP_MAX_BITS = 4096;

  // Register-file kinds, area in 0.001 um2 from their Liberty
  localparam int KINDS = 3;
  localparam int KIND_DEPTH[KINDS] = '{128, 64, 32};
  localparam int KIND_WIDTH[KINDS] = '{64, 64, 46};
  localparam int KIND_AREA[KINDS] = '{275188, 229324, 82413};

  // Pick the kind that covers the array in the least area
  function automatic int array_area(int depth, int width, int area);
    return ((DEPTH + depth - 1) / depth) * ((WIDTH + width - 1) / width) * area;
  endfunction

  function automatic int best_kind();
    int best;
    int best_area;
    best = 0;
    best_area = array_area(KIND_DEPTH[0], KIND_WIDTH[0], KIND_AREA[0]);
    for (int kind = 1; kind < KINDS; kind++) begin
      if (array_area(KIND_DEPTH[kind], KIND_WIDTH[kind], KIND_AREA[kind]) < best_area) begin
        best = kind;
        best_area = array_area(KIND_DEPTH[kind], KIND_WIDTH[kind], KIND_AREA[kind]);
      end
    end
    return best;
  endfunction

  // The ASAP7 synthesis config defines OUI_ASAP7_RAM. Every other build, the
  // Yosys elaboration check included, reads the behavioural array below.
`ifdef OUI_ASAP7_RAM
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif
  localparam bit TILED = MACROS && (DEPTH * WIDTH > FLOP_MAX_BITS);

  if (TILED) begin : g_tiled
    localparam int KIND = best_kind();
    localparam int TILE_DEPTH = KIND_DEPTH[KIND];
    localparam int TILE_WIDTH = KIND_WIDTH[KIND];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_ADDR_W = TILE_ADDR_W + ROW_W;
    localparam int WORD_W = COLS * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] wr_addr;
    logic [FULL_ADDR_W-1:0] rd_addr;
    logic [      ROW_W-1:0] wr_row;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] rd_row_r;
    logic [     WORD_W-1:0] wr_word;
    logic [     WORD_W-1:0] rd_word  [ROWS];

    // split addresses into tile row and tile address
    assign wr_addr = FULL_ADDR_W'(i_wr_addr);
    assign rd_addr = FULL_ADDR_W'(i_rd_addr);
    assign wr_row  = wr_addr[TILE_ADDR_W+:ROW_W];
    assign rd_row  = rd_addr[TILE_ADDR_W+:ROW_W];
    assign wr_word = WORD_W'(i_wr_data);

    // tile array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        oui_ram_tile #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk    (i_clk),
            .i_wr_en  (i_wr_en && (wr_row == ROW_W'(row))),
            .i_wr_addr(wr_addr[TILE_ADDR_W-1:0]),
            .i_wr_data(wr_word[col*TILE_WIDTH+:TILE_WIDTH]),
            .i_rd_en  (i_rd_en && (rd_row == ROW_W'(row))),
            .i_rd_addr(rd_addr[TILE_ADDR_W-1:0]),
            .o_rd_data(rd_word[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Register the read row alongside the macro address, so the row mux adds
    // only a few gates after the macro output. A tile that is not read keeps
    // its output, which holds the read data between reads as the flops do.
    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_row_r <= rd_row;
    end

    assign o_rd_data = rd_word[rd_row_r][WIDTH-1:0];

  end else begin : g_flops
    // A read and a write of one address in one cycle return the old word, as
    // the macros do.
    logic [WIDTH-1:0] mem_r     [DEPTH];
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
  end

`ifndef SYNTHESIS
  // address range
  a_wr_addr :
  assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH));
  a_rd_addr :
  assert property (@(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH));
`endif

endmodule
