// Training beat queue

module oui_chest_queue
  import oui_pkg::*;
  import oui_chest_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_flush,
    input  logic  i_push,
    input  beat_t i_push_beat,
    output logic  o_valid,
    input  logic  i_ready,
    output beat_t o_beat
);

  localparam int BEAT_W = $bits(beat_t);
  localparam int SKID_DEPTH = 3;
  localparam int SKID_COUNT_W = 2;
  localparam int POINTER_W = QUEUE_ADDR_W + 1;

  logic  [   POINTER_W-1:0] write_pointer_r;
  logic  [   POINTER_W-1:0] read_pointer_r;
  logic                     read_valid_r;
  logic  [SKID_COUNT_W-1:0] skid_count_r;
  beat_t                    skid_r          [SKID_DEPTH];
  logic                     ram_empty;
  logic                     ram_read_enable;
  logic  [      BEAT_W-1:0] ram_read_data;
  logic                     pop;
  logic  [QUEUE_ADDR_W-1:0] write_address;
  logic  [SKID_COUNT_W-1:0] skid_count_nxt;

  assign ram_empty = (write_pointer_r == read_pointer_r);
  assign pop = o_valid && i_ready && !i_flush;

  // fetch while the skid buffer has room for every read in flight
  assign ram_read_enable = !i_flush && !ram_empty &&
                     ((SKID_COUNT_W + 1)'(skid_count_r) + (SKID_COUNT_W + 1)'(read_valid_r) <= 1);

  assign write_address = i_flush ? '0 : write_pointer_r[QUEUE_ADDR_W-1:0];

  // Gate the RAM enables with the reset, so that state left over from before reset never
  // reaches the RAM.
  oui_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(BEAT_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_push && i_rst_n),
      .i_wr_addr(write_address),
      .i_wr_data(i_push_beat),
      .i_rd_en  (ram_read_enable && i_rst_n),
      .i_rd_addr(read_pointer_r[QUEUE_ADDR_W-1:0]),
      .o_rd_data(ram_read_data)
  );

  // pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      read_valid_r <= 1'b0;
    end else if (i_flush) begin
      write_pointer_r <= POINTER_W'(i_push);
      read_pointer_r <= '0;
      read_valid_r <= 1'b0;
    end else begin
      if (i_push) write_pointer_r <= write_pointer_r + 1'b1;
      if (ram_read_enable) read_pointer_r <= read_pointer_r + 1'b1;
      read_valid_r <= ram_read_enable;
    end
  end

  // skid buffer, head at entry 0
  always_comb begin
    skid_count_nxt = skid_count_r;
    if (pop) skid_count_nxt = skid_count_nxt - 1'b1;
    if (read_valid_r) skid_count_nxt = skid_count_nxt + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      skid_count_r <= '0;
    end else begin
      skid_count_r <= skid_count_nxt;
    end
  end

  // Reset the beat fields of the skid entries, because the head is decoded ahead of its valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SKID_DEPTH; i++) skid_r[i].info <= '0;
    end else begin
      for (int i = 0; i < SKID_DEPTH; i++) begin
        if (pop) begin
          if (i < SKID_DEPTH - 1) skid_r[i] <= skid_r[i+1];
        end
      end
      if (read_valid_r) begin
        skid_r[int'(skid_count_r)-int'(pop)] <= beat_t'(ram_read_data);
      end
    end
  end

  assign o_valid = (skid_count_r != '0);
  assign o_beat  = skid_r[0];

`ifndef SYNTHESIS
  // the queue never overflows
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_push && !i_flush) |-> ((write_pointer_r - read_pointer_r) < POINTER_W'(QUEUE_DEPTH)));

  // a fetched beat always finds room
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      read_valid_r |-> (int'(skid_count_r) - int'(pop) < SKID_DEPTH));
`endif

endmodule
