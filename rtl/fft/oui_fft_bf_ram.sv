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
  localparam int ADDRESS_W = $clog2(HALF_SETS);
  localparam int WORD_W = NUM_ANT * 2 * OUT_W;

  typedef struct packed {
    logic signed [OUT_W-1:0] re;
    logic signed [OUT_W-1:0] im;
  } level_t;

  typedef level_t [NUM_ANT-1:0] level_set_t;

  // frame position
  logic       [  FRAME_W-1:0] position_r;
  logic       [    ANT_W-1:0] antenna;
  logic       [    BIN_W-1:0] set_position;
  logic                       second;

  // delay RAM access
  logic                       initial_r;
  logic                       read_enable;
  logic       [ADDRESS_W-1:0] read_address;
  logic       [   WORD_W-1:0] read_data;
  logic                       read_pending_r;
  level_set_t                 hold_r;
  level_set_t                 current_r;
  level_set_t                 store_r;
  logic                       write_enable_r;
  logic       [ADDRESS_W-1:0] write_address_r;

  // butterfly
  level_t                     delayed;
  level_t                     sum;
  level_t                     difference;
  level_t                     raw;
  logic                       valid_r;
  level_t                     out_r;

  // decode the frame position
  assign antenna      = position_r[ANT_W-1:0];
  assign set_position = position_r[FRAME_W-1:ANT_W];
  assign second       = set_position[BIN_W-1];

  // prefetch the next set's delay word at each antenna 0
  assign read_enable  = initial_r || (i_valid && (antenna == '0));
  assign read_address = initial_r ? '0 : ADDRESS_W'(set_position + 1'b1);

  oui_ram_1r1w #(
      .DEPTH(HALF_SETS),
      .WIDTH(WORD_W)
  ) u_delay_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write_enable_r && i_rst_n),
      .i_wr_addr(write_address_r),
      .i_wr_data(store_r),
      .i_rd_en  (read_enable && i_rst_n),
      .i_rd_addr(read_address),
      .o_rd_data(read_data)
  );

  // count values and track the prefetch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r     <= '0;
      initial_r      <= 1'b1;
      read_pending_r <= 1'b0;
      write_enable_r <= 1'b0;
      valid_r        <= 1'b0;
    end else begin
      if (i_valid) position_r <= position_r + 1'b1;
      initial_r      <= 1'b0;
      read_pending_r <= read_enable;
      write_enable_r <= i_valid && (antenna == ANT_W'(NUM_ANT - 1));
      valid_r        <= i_valid;
    end
  end

  // Register the RAM word before use. Neither the RAM nor these registers have a reset, because
  // their power-up words reach only the flush frame, and the unknown first window of a netlist
  // simulated from X is pessimism of the cell models.
  always_ff @(posedge i_clk) begin
    if (read_pending_r) hold_r <= level_set_t'(read_data);
    if (i_valid && (antenna == '0)) current_r <= hold_r;
  end

  // add and subtract against this antenna's delayed value
  assign delayed = (antenna == '0) ? hold_r[0] : current_r[antenna];
  assign raw.re = OUT_W'(i_re);
  assign raw.im = OUT_W'(i_im);
  assign sum.re = delayed.re + raw.re;
  assign sum.im = delayed.im + raw.im;
  assign difference.re = delayed.re - raw.re;
  assign difference.im = delayed.im - raw.im;

  // register the output and the word to store
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      out_r <= second ? sum : delayed;
      store_r[antenna] <= second ? difference : raw;
    end
  end

  // latch the write address of each set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) write_address_r <= '0;
    else if (i_valid && (antenna == ANT_W'(NUM_ANT - 1)))
      write_address_r <= set_position[ADDRESS_W-1:0];
  end

  assign o_valid = valid_r;
  assign o_re    = out_r.re;
  assign o_im    = out_r.im;

`ifndef SYNTHESIS
  // the prefetched word is in place when its set starts
  a_prefetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && (antenna == '0)) |-> !(read_pending_r || initial_r));
`endif

endmodule
