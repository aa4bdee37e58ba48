// Internal net probe

interface oui_probe_if
  import oui_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // sync events
  logic                        det_valid;
  logic                        tim_valid;
  logic                        fine_valid;
  logic signed [  ANGLE_W-1:0] fine_angle;
  logic                        fail_valid;
  logic                        restart_valid;
  sync_info_t                  info;
  logic                        nco_load;
  logic signed [    NCO_W-1:0] nco_freq;

  // tone stream, tracking and noise
  logic                        tone_valid;
  tone_beat_t                  tone;
  logic                        corr_valid;
  trk_corr_t                   corr;
  logic                        trim_valid;
  logic signed [    NCO_W-1:0] trim_freq;
  logic        [SMP_IDX_W-1:0] trim_idx;
  logic                        slip_valid;
  logic signed [          1:0] slip;
  logic                        sigma2_valid;
  logic        [         31:0] sigma2;

  // datapath and training events
  logic                        rot_valid;
  smp_set_t                    rot_data;
  logic        [SMP_IDX_W-1:0] rot_idx;
  logic                        desc_valid;
  logic                        desc_ready;
  sym_desc_t                   desc;
  logic                        flush_valid;
  sym_desc_t                   flush_desc;
  logic                        train_valid;
  train_done_t                 train;
  logic                        h_pass_valid;
  train_done_t                 h_pass;
  logic                        h_pass_mtf;
  logic        [    EXP_W-1:0] h_pass_expo;
  logic                        pil_valid;
  pilot_h_t                    pil;
  logic                        tb_sym_valid;
  sym_desc_t                   tb_sym_desc;
  logic        [    EXP_W-1:0] tb_sym_expo;
  logic                        tb_release;

  // drops and gain lock
  logic                        tb_drop;
  logic                        gain_lock;

  // QR store state
  logic        [ QR_BANKS-1:0] qr_ready;
  qr_info_t    [ QR_BANKS-1:0] qr_info;
  logic                        qr_done;

  // record events with their o_info
  typedef struct packed {
    logic [4:0]  kind;
    logic [31:0] p0;
    logic [31:0] power;
    logic [31:0] coarse;
    logic [31:0] fine;
    logic [31:0] angle;
  } event_t;

  localparam logic [4:0] EV_DET = 5'd0;
  localparam logic [4:0] EV_TIM = 5'd1;
  localparam logic [4:0] EV_COARSE = 5'd2;
  localparam logic [4:0] EV_FINE = 5'd3;
  localparam logic [4:0] EV_FAIL = 5'd4;
  localparam logic [4:0] EV_TRIM = 5'd11;
  localparam logic [4:0] EV_SLIP = 5'd12;
  localparam logic [4:0] EV_SIGMA2 = 5'd15;
  localparam logic [4:0] EV_GAIN = 5'd20;
  localparam logic [4:0] EV_RESTART = 5'd24;
  localparam logic [4:0] EV_DROP = 5'd30;

  typedef struct packed {
    logic [SMP_IDX_W-1:0] idx;
    smp_set_t             data;
  } rot_t;

  typedef struct packed {
    train_done_t      pass;
    logic             mtf;
    logic [EXP_W-1:0] expo;
  } h_pass_t;

  typedef struct packed {
    sym_desc_t        desc;
    logic [EXP_W-1:0] expo;
  } tb_sym_t;

  rot_t        rot_q      [$];
  sym_desc_t   desc_q     [$];
  sym_desc_t   flush_q    [$];
  train_done_t train_q    [$];
  h_pass_t     h_pass_q   [$];
  pilot_h_t    pil_q      [$];
  tb_sym_t     tb_sym_q   [$];
  event_t      event_q    [$];
  tone_beat_t  tone_q     [$];
  trk_corr_t   corr_q     [$];
  logic        coarse_due;
  logic        gain_prev;

  function automatic event_t sync_event(logic [4:0] kind, logic signed [NCO_W-1:0] coarse);
    return '{kind, 32'(info.p0), info.power, 32'(coarse), 32'(info.fine_freq), 32'(fine_angle)};
  endfunction

  function automatic event_t value_event(logic [4:0] kind, logic [31:0] a, logic [31:0] b);
    return '{kind, a, b, 32'd0, 32'd0, 32'd0};
  endfunction

  // count open slips
  int slip_open;

  always @(posedge clk) begin
    if (!rst_n || det_valid) slip_open <= 0;
    else
      slip_open <= slip_open + int'(slip_valid) - int'(desc_valid && desc_ready && desc.slip != 0);
  end

  a_one_slip_open :
  assert property (@(posedge clk) disable iff (!rst_n) slip_open <= 1)
  else $error("more than one window slip outstanding");

  // Record a tone buffer symbol once, because it stays valid until it is released.
  logic tb_sym_new;

  always @(posedge clk) begin
    if (!rst_n) tb_sym_new <= 1'b1;
    else if (tb_sym_valid && tb_sym_new) tb_sym_new <= 1'b0;
    else if (tb_release) tb_sym_new <= 1'b1;
  end

  // Take gain lock as low at a reset edge, because the DUT clears it there. A one-cycle
  // reset would otherwise show the fall as an event after the reset.
  always @(posedge clk) begin
    gain_prev <= gain_lock;
    if (!rst_n) begin
      coarse_due <= 1'b0;
      gain_prev  <= 1'b0;
    end else begin
      // record sync and value events
      if (gain_lock !== gain_prev) event_q.push_back(value_event(EV_GAIN, 32'(gain_lock), 32'd0));
      if (det_valid) begin
        event_q.push_back(sync_event(EV_DET, info.coarse_freq));
        coarse_due <= 1'b1;
      end
      if (nco_load && coarse_due) begin
        event_q.push_back(sync_event(EV_COARSE, nco_freq));
        coarse_due <= 1'b0;
      end
      if (tim_valid) event_q.push_back(sync_event(EV_TIM, info.coarse_freq));
      if (fine_valid) event_q.push_back(sync_event(EV_FINE, info.coarse_freq));
      if (fail_valid) event_q.push_back(sync_event(EV_FAIL, info.coarse_freq));
      if (restart_valid) event_q.push_back(sync_event(EV_RESTART, info.coarse_freq));
      if (trim_valid) event_q.push_back(value_event(EV_TRIM, 32'(trim_freq), 32'(trim_idx)));
      if (slip_valid) event_q.push_back(value_event(EV_SLIP, 32'(slip), 32'd0));
      if (sigma2_valid) event_q.push_back(value_event(EV_SIGMA2, sigma2, 32'd0));
      if (tb_drop) event_q.push_back(value_event(EV_DROP, 32'd0, 32'd0));

      // record the streams
      if (tone_valid) tone_q.push_back(tone);
      if (rot_valid) rot_q.push_back('{rot_idx, rot_data});
      if (desc_valid && desc_ready) desc_q.push_back(desc);
      if (flush_valid) flush_q.push_back(flush_desc);
      if (train_valid) train_q.push_back(train);
      if (h_pass_valid) h_pass_q.push_back('{h_pass, h_pass_mtf, h_pass_expo});
      if (pil_valid) pil_q.push_back(pil);
      if (tb_sym_valid && tb_sym_new) tb_sym_q.push_back('{tb_sym_desc, tb_sym_expo});
      if (corr_valid) corr_q.push_back(corr);
    end
  end

  // pair data-pass QR and tone
  typedef struct packed {
    int     tag;
    int     bank;
    int     done_bank;
    longint tone_cycle;
    longint done_cycle;
  } qr_pair_t;

  longint                  qr_data_done    [int];
  int                      qr_data_bank    [int];
  int                      qr_open         [int];
  qr_pair_t                qr_pair_q       [$];
  longint                  cycle;
  logic     [QR_BANKS-1:0] qr_ready_prev;
  int                      qr_done_lost;
  int                      qr_checks;
  logic                    first_data_tone;

  assign first_data_tone = tone_valid && tone.first && tone.desc.kind == SYM_DATA
      && tone.desc.idx == '0;

  // Take the pass of a qr_done from the bank whose ready bit rises with it, because qr_done
  // itself carries no bank.
  always @(posedge clk) begin
    qr_ready_prev <= qr_ready;
    if (!rst_n) begin
      cycle <= 0;
      qr_data_done.delete();
      qr_data_bank.delete();
      qr_open.delete();
    end else begin
      cycle <= cycle + 1;

      // record completed passes
      if (qr_done) begin
        bit rose;
        rose = 0;
        for (int b = 0; b < QR_BANKS; b++) begin
          if (qr_ready[b] && !qr_ready_prev[b]) begin
            int tag;
            rose = 1;
            tag  = int'(qr_info[b].tag);
            if (!qr_info[b].mtf) begin
              qr_data_done.delete(tag);
              qr_open.delete(tag);
            end else if (qr_open.exists(tag)) begin
              qr_pair_q[qr_open[tag]].done_cycle = cycle;
              qr_pair_q[qr_open[tag]].done_bank  = b;
              qr_open.delete(tag);
            end else begin
              qr_data_done[tag] = cycle;
              qr_data_bank[tag] = b;
            end
          end
        end
        if (!rose) qr_done_lost++;
      end

      // pair the first data tone
      if (first_data_tone) begin
        qr_pair_t pair;
        int tag;
        tag = int'(tone.desc.ctx.tag);
        pair.tag = tag;
        pair.bank = int'(tone.desc.qr_bank);
        pair.tone_cycle = cycle;
        pair.done_cycle = -1;
        pair.done_bank = -1;
        if (qr_data_done.exists(tag)) begin
          pair.done_cycle = qr_data_done[tag];
          pair.done_bank  = qr_data_bank[tag];
          qr_data_done.delete(tag);
        end else begin
          qr_open[tag] = qr_pair_q.size();
        end
        qr_pair_q.push_back(pair);
        qr_checks++;
      end
    end
  end

  initial begin
    qr_checks = 0;
    qr_done_lost = 0;
  end

  a_qr_before_data :
  assert property (@(posedge clk) disable iff (!rst_n) first_data_tone |->
      qr_ready[tone.desc.qr_bank] && qr_info[tone.desc.qr_bank].mtf
      && qr_info[tone.desc.qr_bank].tag == tone.desc.ctx.tag)
  else $error("first data tone of tag %0d left the FFT before its data-pass QR was complete",
              tone.desc.ctx.tag);

endinterface
