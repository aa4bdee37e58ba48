// QR store with two banks

module oui_sqrd_store
  import oui_pkg::*;
  import oui_sqrd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // pass control
    input  logic                       i_begin,
    input  logic                       i_begin_bank,
    input  qr_info_t                   i_begin_info,
    input  logic                       i_complete,
    // layer writes of the running pass
    input  logic     [MAX_STREAMS-1:0] i_wr_en,
    input  meta_t    [MAX_STREAMS-1:0] i_wr_meta,
    input  layer_t   [MAX_STREAMS-1:0] i_wr_layer,
    // read port
    input  logic                       i_rd_en,
    input  logic                       i_rd_bank,
    input  logic     [ USED_IDX_W-1:0] i_rd_tone,
    output qr_word_t                   o_rd_data,
    // bank state
    output logic     [   QR_BANKS-1:0] o_ready,
    output qr_info_t [   QR_BANKS-1:0] o_info,
    output logic                       o_done
);

  localparam int DEPTH = QR_BANKS * MAX_USED;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int R_COL_W = $bits(r_t);
  localparam int HEAD_W = $bits(layer_t) - MAX_STREAMS * R_COL_W;

  logic     [MAX_STREAMS-1:0][ADDR_W-1:0] wr_addr;
  logic     [     ADDR_W-1:0]             rd_addr;
  layer_t   [MAX_STREAMS-1:0]             layer;
  logic                                   rd_valid_r;
  logic     [   QR_BANKS-1:0]             ready_r;
  qr_info_t [   QR_BANKS-1:0]             info_r;
  logic                                   run_bank_r;
  logic                                   done_r;

  // place bank b at address b * MAX_USED
  assign rd_addr = i_rd_bank ? ADDR_W'(i_rd_tone) + ADDR_W'(MAX_USED) : ADDR_W'(i_rd_tone);

  // Keep one RAM per layer, so that every column step writes its own layer. Layer l stores
  // only the l entries of R above its diagonal, r_col[0] to r_col[l - 1].
  for (genvar l = 0; l < MAX_STREAMS; l++) begin : g_layer
    localparam int KEPT_W = HEAD_W + l * R_COL_W;

    logic [KEPT_W-1:0] wr_data;
    logic [KEPT_W-1:0] ram_data;
    logic [KEPT_W-1:0] layer_r;

    assign wr_addr[l] = i_wr_meta[l].bank ? ADDR_W'(i_wr_meta[l].tone) + ADDR_W'(MAX_USED)
                                          : ADDR_W'(i_wr_meta[l].tone);

    // drop the entries of r_col that the layer never holds, and read them back as zero
    if (l == 0) begin : g_head
      assign wr_data  = i_wr_layer[l][$bits(layer_t)-1-:HEAD_W];
      assign layer[l] = layer_t'({layer_r, {(MAX_STREAMS * R_COL_W) {1'b0}}});
    end else begin : g_entries
      assign wr_data = {i_wr_layer[l][$bits(layer_t)-1-:HEAD_W], i_wr_layer[l][l*R_COL_W-1:0]};
      assign layer[l] = layer_t'({
        layer_r[KEPT_W-1-:HEAD_W], {((MAX_STREAMS - l) * R_COL_W) {1'b0}}, layer_r[l*R_COL_W-1:0]
      });
    end

    // Gate the RAM enables with the reset, so that state left over from before reset never
    // reaches the RAM.
    oui_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(KEPT_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (i_wr_en[l] && i_rst_n),
        .i_wr_addr(wr_addr[l]),
        .i_wr_data(wr_data),
        .i_rd_en  (i_rd_en && i_rst_n),
        .i_rd_addr(rd_addr),
        .o_rd_data(ram_data)
    );

    // register the RAM output
    always_ff @(posedge i_clk) begin
      if (rd_valid_r) layer_r <= ram_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_valid_r <= 1'b0;
    else rd_valid_r <= i_rd_en;
  end

  // gather the word, column j of R above the diagonal coming from layer j
  always_comb begin
    o_rd_data = '0;
    for (int l = 0; l < MAX_STREAMS; l++) begin
      o_rd_data.q[l]      = layer[l].q;
      o_rd_data.r_diag[l] = layer[l].r_diag;
      o_rd_data.r_gain[l] = layer[l].r_gain;
      o_rd_data.order[l]  = layer[l].order;
      o_rd_data.snr[l]    = layer[l].snr;
    end
    for (int i = 0; i < MAX_STREAMS; i++) begin
      for (int j = i + 1; j < MAX_STREAMS; j++) begin
        o_rd_data.r_off[i*(2*MAX_STREAMS-i-1)/2+j-i-1] = layer[j].r_col[i];
      end
    end
  end

  // track the ready flags and pass information
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r    <= '0;
      info_r     <= '0;
      run_bank_r <= 1'b0;
      done_r     <= 1'b0;
    end else begin
      done_r <= i_complete;
      if (i_begin) begin
        ready_r[i_begin_bank] <= 1'b0;
        info_r[i_begin_bank]  <= i_begin_info;
        run_bank_r            <= i_begin_bank;
      end
      if (i_complete) ready_r[run_bank_r] <= 1'b1;
    end
  end

  assign o_ready = ready_r;
  assign o_info  = info_r;
  assign o_done  = done_r;

`ifndef SYNTHESIS
  // writes only go to the bank of the running pass, which is not ready
  for (genvar l = 0; l < MAX_STREAMS; l++) begin : g_check
    a_write_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_en[l] |-> (i_wr_meta[l].bank == run_bank_r) && !ready_r[i_wr_meta[l].bank]);
  end

  // a pass completes only after it began
  a_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_complete |-> !i_begin);
`endif

endmodule
