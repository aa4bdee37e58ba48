// FIFO random bench

module oui_fifo_bench #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic [31:0] o_exits,
    output logic [31:0] o_full_cycles
);

  logic [  WIDTH-1:0] data;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;
  logic               push;
  logic               pop;
  logic               mark;
  logic [  WIDTH-1:0] push_data;
  logic               armed;
  logic [COUNT_W-1:0] ref_count;
  logic               accept;
  logic               take;
  logic               track_in;
  logic [COUNT_W-1:0] track_ahead;
  logic [COUNT_W-1:0] track_wait;
  logic [  WIDTH-1:0] track_data;
  logic               track_exit;
  logic [        1:0] phase_r;
  logic [       31:0] draw;
  logic [       31:0] cycle_r;

  // Vary the push and pop rates in phases so that the FIFO runs both full and empty.
  always_ff @(posedge i_clk) begin
    draw      <= $urandom;
    push_data <= WIDTH'($urandom);
    if (!i_rst_n) begin
      cycle_r <= '0;
      phase_r <= 2'd0;
    end else begin
      cycle_r <= cycle_r + 1;
      if (cycle_r[7:0] == 8'hff) phase_r <= 2'($urandom);
    end
  end

  // drive legal pushes and pops
  always_comb begin
    case (phase_r)
      2'd0: begin
        push = draw[3:0] < 4'd12;
        pop  = draw[7:4] < 4'd4;
      end
      2'd1: begin
        push = draw[3:0] < 4'd4;
        pop  = draw[7:4] < 4'd12;
      end
      default: begin
        push = draw[0];
        pop  = draw[4];
      end
    endcase
    pop  = pop && !empty;
    push = push && (!full || pop);
    mark = draw[9:8] == 2'd0;
  end

  oui_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (push_data),
      .i_pop  (pop),
      .o_data (data),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  oui_fifo_ref #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ref (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (push),
      .i_data       (push_data),
      .i_pop        (pop),
      .i_mark       (mark),
      .o_armed      (armed),
      .o_count      (ref_count),
      .o_accept     (accept),
      .o_take       (take),
      .o_track_in   (track_in),
      .o_track_ahead(track_ahead),
      .o_track_wait (track_wait),
      .o_track_data (track_data),
      .o_track_exit (track_exit)
  );

  oui_fifo_sva #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_sva (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (push),
      .i_data       (push_data),
      .i_fifo_data  (data),
      .i_empty      (empty),
      .i_full       (full),
      .i_count      (count),
      .i_armed      (armed),
      .i_ref_count  (ref_count),
      .i_track_in   (track_in),
      .i_track_ahead(track_ahead),
      .i_track_wait (track_wait),
      .i_track_data (track_data),
      .i_track_exit (track_exit)
  );

  // count checked events
  always_ff @(posedge i_clk) begin
    if (!armed) begin
      o_exits       <= '0;
      o_full_cycles <= '0;
    end else begin
      o_exits       <= o_exits + 32'(track_exit);
      o_full_cycles <= o_full_cycles + 32'(full && i_rst_n);
    end
  end

  logic unused;
  assign unused = ^{accept, take, draw[31:10]};

endmodule
