// FFT first butterfly with RAM delay line

module oui_fft_bf_ram
  import oui_pkg::*;
  import oui_fft_pkg::*;
#(
    localparam int IN_W  = level_w(0),
    localparam int OUT_W = level_w(1)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic signed [ IN_W-1:0] i_re,
    input  logic signed [ IN_W-1:0] i_im,
    output logic                    o_valid,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  localparam int HALF_SETS = FFT_N / 2;
  localparam int ADDR_W = $clog2(HALF_SETS);
  localparam int WORD_W = NUM_ANT * 2 * OUT_W;

  typedef struct packed {
    logic signed [OUT_W-1:0] re;
    logic signed [OUT_W-1:0] im;
  } level_t;

  typedef level_t [NUM_ANT-1:0] level_set_t;

  // frame position
  logic       [FRAME_W-1:0] pos_r;
  logic       [  ANT_W-1:0] ant;
  logic       [  BIN_W-1:0] set_pos;
  logic                     second;

  // delay RAM access
  logic                     init_r;
  logic                     rd_en;
  logic       [ ADDR_W-1:0] rd_addr;
  logic       [ WORD_W-1:0] rd_data;
  logic                     rd_pend_r;
  level_set_t               hold_r;
  level_set_t               cur_r;
  level_set_t               store_r;
  logic                     wr_en_r;
  logic       [ ADDR_W-1:0] wr_addr_r;

  // butterfly
  level_t                   delayed;
  level_t                   sum;
  level_t                   diff;
  level_t                   raw;
  logic                     valid_r;
  level_t                   out_r;

  assign ant     = pos_r[ANT_W-1:0];
  assign set_pos = pos_r[FRAME_W-1:ANT_W];
  assign second  = set_pos[BIN_W-1];

  // prefetch the next set's delay word at each antenna 0
  assign rd_en   = init_r || (i_valid && (ant == '0));
  assign rd_addr = init_r ? '0 : ADDR_W'(set_pos + 1'b1);

  oui_ram_1r1w #(
      .DEPTH(HALF_SETS),
      .WIDTH(WORD_W)
  ) u_delay_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en_r && i_rst_n),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(store_r),
      .i_rd_en  (rd_en && i_rst_n),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // count values and track the prefetch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r     <= '0;
      init_r    <= 1'b1;
      rd_pend_r <= 1'b0;
      wr_en_r   <= 1'b0;
      valid_r   <= 1'b0;
    end else begin
      if (i_valid) pos_r <= pos_r + 1'b1;
      init_r    <= 1'b0;
      rd_pend_r <= rd_en;
      wr_en_r   <= i_valid && (ant == ANT_W'(NUM_ANT - 1));
      valid_r   <= i_valid;
    end
  end

  // register the RAM word before use
  always_ff @(posedge i_clk) begin
    if (rd_pend_r) hold_r <= level_set_t'(rd_data);
    if (i_valid && (ant == '0)) cur_r <= hold_r;
  end

  // add and subtract against this antenna's delayed value
  assign delayed = (ant == '0) ? hold_r[0] : cur_r[ant];
  assign raw.re  = OUT_W'(i_re);
  assign raw.im  = OUT_W'(i_im);
  assign sum.re  = delayed.re + raw.re;
  assign sum.im  = delayed.im + raw.im;
  assign diff.re = delayed.re - raw.re;
  assign diff.im = delayed.im - raw.im;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      out_r <= second ? sum : delayed;
      store_r[ant] <= second ? diff : raw;
      if (ant == ANT_W'(NUM_ANT - 1)) wr_addr_r <= set_pos[ADDR_W-1:0];
    end
  end

  assign o_valid = valid_r;
  assign o_re    = out_r.re;
  assign o_im    = out_r.im;

`ifndef SYNTHESIS
  // the prefetched word is in place when its set starts
  a_prefetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && (ant == '0)) |-> !(rd_pend_r || init_r));
`endif

endmodule
