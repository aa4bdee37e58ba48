// LLR buffer random bench

module oui_llr_buf_bench
  import oui_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int LATENCY = 4,
    localparam int COUNT_W = $clog2(DEPTH + 16),
    localparam int RAM_W   = $clog2(DEPTH + 1)
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic [31:0] o_exits,
    output logic [31:0] o_full_cycles
);

  logic                       llr_valid;
  llr_beat_t                  llr;
  logic                       credit_ret;
  logic                       tvalid;
  logic                       tready;
  logic      [LLR_DATA_W-1:0] tdata;
  logic      [LLR_USER_W-1:0] tuser;
  logic                       tlast;
  logic                       overflow;
  logic                       pending;
  logic                       mark;
  logic                       armed;
  logic      [   COUNT_W-1:0] credit;
  logic      [   COUNT_W-1:0] held;
  logic                       track_in;
  logic      [   COUNT_W-1:0] track_ahead;
  logic                       track_exit;
  llr_beat_t                  track_beat;
  logic                       track_late;
  logic      [   LATENCY-1:0] fresh;
  logic      [          31:0] draw;
  logic      [           1:0] phase_r;
  logic      [          31:0] cycle_r;

  // Change the write and ready rates in phases so that the buffer both fills and drains.
  always_ff @(posedge i_clk) begin
    draw <= $urandom;
    llr  <= llr_beat_t'({$urandom, $urandom});
    if (!i_rst_n) begin
      cycle_r <= '0;
      phase_r <= 2'd0;
    end else begin
      cycle_r <= cycle_r + 1;
      if (cycle_r[8:0] == 9'h1ff) phase_r <= 2'($urandom);
    end
  end

  // write only with credit
  always_comb begin
    case (phase_r)
      2'd0: begin
        llr_valid = draw[3:0] < 4'd12;
        tready    = draw[7:4] < 4'd3;
      end
      2'd1: begin
        llr_valid = draw[3:0] < 4'd3;
        tready    = 1'b1;
      end
      default: begin
        llr_valid = draw[0];
        tready    = draw[4];
      end
    endcase
    llr_valid = llr_valid && (credit != '0);
    mark      = draw[9:8] == 2'd0;
  end

  oui_ctl_llr_buf #(
      .DEPTH(DEPTH)
  ) dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_llr_valid (llr_valid),
      .i_llr       (llr),
      .o_credit_ret(credit_ret),
      .o_tvalid    (tvalid),
      .i_tready    (tready),
      .o_tdata     (tdata),
      .o_tuser     (tuser),
      .o_tlast     (tlast),
      .o_overflow  (overflow),
      .o_pending   (pending)
  );

  oui_llr_buf_ref #(
      .DEPTH  (DEPTH),
      .LATENCY(LATENCY)
  ) u_ref (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_llr_valid  (llr_valid),
      .i_llr        (llr),
      .i_credit_ret (credit_ret),
      .i_tvalid     (tvalid),
      .i_tready     (tready),
      .i_mark       (mark),
      .o_armed      (armed),
      .o_credit     (credit),
      .o_held       (held),
      .o_track_in   (track_in),
      .o_track_ahead(track_ahead),
      .o_track_exit (track_exit),
      .o_track_beat (track_beat),
      .o_track_late (track_late),
      .o_fresh      (fresh)
  );

  oui_llr_buf_sva #(
      .DEPTH(DEPTH)
  ) u_sva (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_llr_valid (llr_valid),
      .i_credit_ret(credit_ret),
      .i_tvalid    (tvalid),
      .i_tready    (tready),
      .i_tdata     (tdata),
      .i_tuser     (tuser),
      .i_tlast     (tlast),
      .i_overflow  (overflow),
      .i_pending   (pending),
      .i_ram_count (RAM_W'(dut.count_r)),
      .i_armed     (armed),
      .i_credit    (credit),
      .i_held      (held),
      .i_track_in  (track_in),
      .i_track_exit(track_exit),
      .i_track_beat(track_beat),
      .i_track_late(track_late)
  );

  // count checked events
  always_ff @(posedge i_clk) begin
    if (!armed) begin
      o_exits       <= '0;
      o_full_cycles <= '0;
    end else begin
      o_exits       <= o_exits + 32'(track_exit);
      o_full_cycles <= o_full_cycles + 32'(i_rst_n && (held == COUNT_W'(DEPTH + 4)));
    end
  end

  logic unused;
  assign unused = ^{track_ahead, fresh, draw[31:10]};

endmodule
