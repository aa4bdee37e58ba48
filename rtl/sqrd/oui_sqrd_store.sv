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
  localparam int LAYER_W = $bits(layer_t);

  logic     [MAX_STREAMS-1:0][ ADDR_W-1:0] wr_addr;
  logic     [     ADDR_W-1:0]              rd_addr;
  logic     [MAX_STREAMS-1:0][LAYER_W-1:0] ram_data;
  layer_t   [MAX_STREAMS-1:0]              layer_r;
  logic                                    rd_valid_r;
  logic     [   QR_BANKS-1:0]              ready_r;
  qr_info_t [   QR_BANKS-1:0]              info_r;
  logic                                    run_bank_r;
  logic                                    done_r;

  // place bank b at address b * MAX_USED
  assign rd_addr = i_rd_bank ? ADDR_W'(i_rd_tone) + ADDR_W'(MAX_USED) : ADDR_W'(i_rd_tone);

  // keep one RAM per layer, so that every column step writes its own layer
  for (genvar l = 0; l < MAX_STREAMS; l++) begin : g_layer
    assign wr_addr[l] = i_wr_meta[l].bank ? ADDR_W'(i_wr_meta[l].tone) + ADDR_W'(MAX_USED)
                                          : ADDR_W'(i_wr_meta[l].tone);

    // Gate the RAM enables with the reset, so that state left over from before reset never
    // reaches the RAM.
    oui_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(LAYER_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (i_wr_en[l] && i_rst_n),
        .i_wr_addr(wr_addr[l]),
        .i_wr_data(i_wr_layer[l]),
        .i_rd_en  (i_rd_en && i_rst_n),
        .i_rd_addr(rd_addr),
        .o_rd_data(ram_data[l])
    );
  end

  // register the RAM outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_valid_r <= 1'b0;
    else rd_valid_r <= i_rd_en;
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      for (int l = 0; l < MAX_STREAMS; l++) layer_r[l] <= layer_t'(ram_data[l]);
    end
  end

  // gather the word, column j of R above the diagonal coming from layer j
  always_comb begin
    o_rd_data = '0;
    for (int l = 0; l < MAX_STREAMS; l++) begin
      o_rd_data.q[l]      = layer_r[l].q;
      o_rd_data.r_diag[l] = layer_r[l].r_diag;
      o_rd_data.r_gain[l] = layer_r[l].r_gain;
      o_rd_data.order[l]  = layer_r[l].order;
      o_rd_data.snr[l]    = layer_r[l].snr;
    end
    for (int i = 0; i < MAX_STREAMS; i++) begin
      for (int j = i + 1; j < MAX_STREAMS; j++) begin
        o_rd_data.r_off[i*(2*MAX_STREAMS-i-1)/2+j-i-1] = layer_r[j].r_col[i];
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
