// Channel estimation

module oui_chest
  import oui_pkg::*;
  import oui_chest_pkg::*;
  import oui_ready_order_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // tone stream
    input  logic                         i_tone_valid,
    input  tone_beat_t                   i_tone,
    // fine CFO
    input  logic                         i_fine_valid,
    input  logic signed [   ANGLE_W-1:0] i_fine_angle,
    // training complete
    input  logic                         i_train_valid,
    input  train_done_t                  i_train,
    // pass progress
    output logic                         o_pass_valid,
    output train_done_t                  o_pass,
    output logic                         o_pass_mtf,
    output logic        [     EXP_W-1:0] o_pass_expo,
    output logic                         o_pass_bw40,
    output logic                         o_pass_smooth,
    output logic        [  USED_IDX_W:0] o_ready_cnt,
    // H read port
    input  logic                         i_h_rd_en,
    input  logic        [USED_IDX_W-1:0] i_h_rd_tone,
    output h_word_t                      o_h_rd_data,
    // noise
    output logic                         o_sigma2_valid,
    output logic        [  SIGMA2_W-1:0] o_sigma2,
    output logic        [     EXP_W-1:0] o_sigma2_expo,
    output logic        [   FLOOR_W-1:0] o_sigma2_floor,
    // pilot channel
    output logic                         o_pil_valid,
    output pilot_h_t                     o_pil
);

  localparam int ACC_WORD_W = $bits(acc_word_t);
  localparam int STORE_ADDRESS_W = $clog2(MAX_USED);

  // input register
  logic                          in_valid;
  tone_beat_t                    in_beat;
  logic                          pending_first_r;
  logic        [   USED_IDX_W:0] used_count_r;
  logic                          in_train;
  logic        [   USED_IDX_W:0] in_used;
  logic                          in_first;
  logic                          push;
  logic                          flush;
  beat_t                         push_beat;

  // queue and update
  logic                          queue_valid;
  logic                          queue_ready;
  beat_t                         queue_beat;
  logic                          fine_armed_r;
  logic                          rotation_ready_r;
  logic                          cordic_start;
  logic                          cordic_done;
  logic signed [       CS_W-1:0] rotation_cos;
  logic signed [       CS_W-1:0] rotation_sin;
  logic                          update_read_enable;
  logic        [ USED_IDX_W-1:0] update_read_tone;
  logic                          update_write_enable;
  logic        [ USED_IDX_W-1:0] update_write_tone;
  acc_word_t                     update_write_data;
  logic                          done_valid;
  beat_info_t                    done_info;
  logic        [      EXP_W-1:0] done_exponent;
  logic                          difference_valid;
  diff_word_t                    difference;

  // H store port
  logic                          left_r;
  logic                          right_r;
  logic        [ USED_IDX_W-1:0] sqrd_tone_r;
  logic                          port_free;
  logic                          pilot_read;
  logic                          ram_read_enable;
  logic        [ USED_IDX_W-1:0] ram_read_tone;
  logic                          path_valid;
  rd_role_e                      path_role;
  acc_word_t                     ram_read_data;
  logic        [ ACC_WORD_W-1:0] ram_read_bits;

  // pass state
  logic                          pass_valid_r;
  train_done_t                   pass_r;
  logic                          pass_mtf_r;
  logic        [      EXP_W-1:0] pass_exponent_r;
  logic                          pass_bw40_r;
  logic                          pass_smooth_r;
  logic        [    FLOOR_W-1:0] pass_floor_r;
  logic        [   USED_IDX_W:0] ready_count_r;
  logic                          train_seen_r;
  train_done_t                   train_r;
  logic                          mtf_begun_r;
  logic                          current_valid_r;
  logic        [            1:0] current_index_r;
  logic        [      POS_W-1:0] current_position_r;
  logic                          current_done_r;
  logic        [      EXP_W-1:0] current_exponent_r;
  logic                          current_bw40_r;
  logic                          current_smooth_r;
  logic                          ltf_event;
  logic                          mtf_last_symbol;
  logic                          mtf_begin;
  logic                          mtf_active;
  logic                          mtf_event;
  logic        [      POS_W-1:0] previous_position_r;
  logic                          ltf_begin;
  logic                          sigma_final;
  logic                          pilot_start;
  logic                          pilot_busy_r;
  logic        [PILOT_IDX_W-1:0] pilot_index_r;
  logic                          pilot_valid_path;
  logic        [PILOT_IDX_W-1:0] pilot_index_path;
  h_word_t                       pilot_h_path;
  logic                          pilot_valid_r;
  pilot_h_t                      pilot_r;
  logic                          noise_valid;
  logic        [   USED_IDX_W:0] done_used;
  logic        [   SIGMA2_W-1:0] noise_sigma2;

  // ready count of a tone plan after a beat position
  function automatic logic [USED_IDX_W:0] ready_count(logic bw40, logic smooth,
                                                      logic [POS_W-1:0] position);
    if (bw40) return smooth ? READY_CNT_40_SM[position] : READY_CNT_40[position];
    return smooth ? READY_CNT_20_SM[position] : READY_CNT_20[position];
  endfunction

  // register the tone stream
  oui_tone_beat_register u_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tone_valid),
      .i_beat (i_tone),
      .o_valid(in_valid),
      .o_beat (in_beat)
  );

  // keep used training beats, marking the first and last of each symbol
  assign in_train = (in_beat.desc.kind == SYM_LTF) || (in_beat.desc.kind == SYM_MTF);
  assign in_used  = bin_to_used(in_beat.desc.ctx.bw40, in_beat.bin);
  assign in_first = in_beat.first || pending_first_r;
  assign push     = in_valid && in_train && in_used[USED_IDX_W];
  assign flush    = push && in_first && (in_beat.desc.kind == SYM_LTF) && (in_beat.desc.idx == '0);

  always_comb begin
    push_beat = '0;
    push_beat.info.tag = in_beat.desc.ctx.tag;
    push_beat.info.bw40 = in_beat.desc.ctx.bw40;
    push_beat.info.smooth = in_beat.desc.ctx.smooth;
    push_beat.info.sigma2_floor = in_beat.desc.ctx.sigma2_floor;
    push_beat.info.qr_bank = in_beat.desc.qr_bank;
    push_beat.info.mtf = (in_beat.desc.kind == SYM_MTF);
    push_beat.info.idx = in_beat.desc.idx[1:0];
    push_beat.info.first = in_first;
    push_beat.info.last = ((in_first ? '0 : used_count_r) == used_count(in_beat.desc.ctx.bw40) - 1'b1);
    push_beat.info.expo = in_beat.expo;
    push_beat.info.bin = in_beat.bin;
    push_beat.info.tone = in_used[USED_IDX_W-1:0];
    push_beat.data = in_beat.data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_first_r <= 1'b0;
      used_count_r    <= '0;
    end else if (in_valid && in_train) begin
      if (push) begin
        pending_first_r <= 1'b0;
        used_count_r    <= (in_first ? '0 : used_count_r) + 1'b1;
      end else if (in_beat.first) begin
        pending_first_r <= 1'b1;
        used_count_r    <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) previous_position_r <= bin_pos(in_beat.bin);
  end

  oui_chest_queue u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_push     (push),
      .i_push_beat(push_beat),
      .o_valid    (queue_valid),
      .i_ready    (queue_ready),
      .o_beat     (queue_beat)
  );

  // start the rotation factor of long symbol 1
  assign cordic_start = i_fine_valid && fine_armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_armed_r <= 1'b0;
      rotation_ready_r <= 1'b0;
    end else if (flush) begin
      fine_armed_r <= 1'b1;
      rotation_ready_r <= 1'b0;
    end else begin
      if (cordic_start) fine_armed_r <= 1'b0;
      if (cordic_done) rotation_ready_r <= 1'b1;
    end
  end

  oui_chest_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(cordic_start),
      .i_angle(i_fine_angle),
      .o_done (cordic_done),
      .o_cos  (rotation_cos),
      .o_sin  (rotation_sin)
  );

  // give the read port to oui_sqrd, then the update, then the pilots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r  <= 1'b0;
      right_r <= 1'b0;
    end else begin
      left_r  <= i_h_rd_en && pass_smooth_r;
      right_r <= left_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sqrd_tone_r <= '0;
    else if (i_h_rd_en) sqrd_tone_r <= i_h_rd_tone;
  end

  assign port_free  = !i_h_rd_en && !left_r && !right_r;
  assign pilot_read = pilot_busy_r && port_free && !update_read_enable;

  always_comb begin
    ram_read_enable = 1'b1;
    ram_read_tone = update_read_tone;
    path_valid = 1'b0;
    path_role = ROLE_CENTER;
    if (i_h_rd_en) begin
      ram_read_tone = i_h_rd_tone;
      path_valid = 1'b1;
    end else if (left_r) begin
      ram_read_tone = has_left(pass_bw40_r, sqrd_tone_r) ? sqrd_tone_r - 1'b1 : sqrd_tone_r;
      path_valid = 1'b1;
      path_role = ROLE_LEFT;
    end else if (right_r) begin
      ram_read_tone = has_right(pass_bw40_r, sqrd_tone_r) ? sqrd_tone_r + 1'b1 : sqrd_tone_r;
      path_valid = 1'b1;
      path_role = ROLE_RIGHT;
    end else if (pilot_read) begin
      ram_read_tone = pilot_tone(pass_bw40_r, pilot_index_r);
      path_valid = 1'b1;
      path_role = ROLE_PILOT;
    end else if (!update_read_enable) begin
      ram_read_enable = 1'b0;
    end
  end

  oui_chest_update u_update (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_beat_valid      (queue_valid),
      .o_beat_ready      (queue_ready),
      .i_beat            (queue_beat),
      .i_port_free       (port_free),
      .i_rotation_ready  (rotation_ready_r),
      .i_cos             (rotation_cos),
      .i_sin             (rotation_sin),
      .o_read_enable     (update_read_enable),
      .o_read_tone       (update_read_tone),
      .i_read_data       (ram_read_data),
      .o_write_enable    (update_write_enable),
      .o_write_tone      (update_write_tone),
      .o_write_data      (update_write_data),
      .o_done_valid      (done_valid),
      .o_done_info       (done_info),
      .o_done_exponent   (done_exponent),
      .o_difference_valid(difference_valid),
      .o_difference      (difference)
  );

  // Gate the RAM enables with the reset, so that state left over from before reset never
  // reaches the RAM.
  oui_ram_1r1w #(
      .DEPTH(MAX_USED),
      .WIDTH(ACC_WORD_W)
  ) u_store (
      .i_clk    (i_clk),
      .i_wr_en  (update_write_enable && i_rst_n),
      .i_wr_addr(STORE_ADDRESS_W'(update_write_tone)),
      .i_wr_data(update_write_data),
      .i_rd_en  (ram_read_enable && i_rst_n),
      .i_rd_addr(STORE_ADDRESS_W'(ram_read_tone)),
      .o_rd_data(ram_read_bits)
  );

  assign ram_read_data = acc_word_t'(ram_read_bits);

  oui_chest_read u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_read_valid (path_valid),
      .i_read_role  (path_role),
      .i_read_tone  (ram_read_tone),
      .i_read_pilot (pilot_index_r),
      .i_ram_data   (ram_read_data),
      .i_shift      (SHIFT_W'(pass_r.n_ltf_log2)),
      .i_smooth     (pass_smooth_r),
      .o_h_data     (o_h_rd_data),
      .o_pilot_valid(pilot_valid_path),
      .o_pilot_index(pilot_index_path),
      .o_pilot_h    (pilot_h_path)
  );

  // derive pass events from written beats
  assign done_used = used_count(done_info.bw40);
  assign ltf_event = done_valid && !done_info.mtf && (done_info.idx == 2'd1);
  assign ltf_begin = ltf_event && done_info.first;
  assign sigma_final = ltf_event && done_info.last;
  assign mtf_last_symbol = current_valid_r
                         && (current_index_r == 2'((1 << train_r.n_ltf_log2) - 1));
  assign mtf_begin = train_seen_r && !mtf_begun_r && mtf_last_symbol;
  assign mtf_active = mtf_begun_r || mtf_begin;
  assign mtf_event    = done_valid && done_info.mtf && train_seen_r &&
                        (done_info.idx == 2'((1 << train_r.n_ltf_log2) - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_seen_r       <= 1'b0;
      train_r            <= '0;
      mtf_begun_r        <= 1'b0;
      current_valid_r    <= 1'b0;
      current_index_r    <= '0;
      current_position_r <= '0;
      current_done_r     <= 1'b0;
      current_exponent_r <= '0;
      current_bw40_r     <= 1'b0;
      current_smooth_r   <= 1'b0;
    end else begin
      if (done_valid && done_info.first && !done_info.mtf && (done_info.idx == 2'd0)) begin
        train_seen_r <= 1'b0;
        mtf_begun_r <= 1'b0;
        current_valid_r <= 1'b0;
      end else begin
        if (i_train_valid) begin
          train_seen_r <= 1'b1;
          train_r      <= i_train;
        end
        if (mtf_begin) mtf_begun_r <= 1'b1;
        if (done_valid && done_info.mtf) begin
          current_valid_r <= 1'b1;
          current_index_r <= done_info.idx;
          current_position_r <= bin_pos(done_info.bin);
          current_done_r <= done_info.last;
          current_exponent_r <= done_exponent;
          current_bw40_r <= done_info.bw40;
          current_smooth_r <= done_info.smooth;
        end
      end
    end
  end

  // track the pass and its ready count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r    <= 1'b0;
      pass_r          <= '0;
      pass_mtf_r      <= 1'b0;
      pass_exponent_r <= '0;
      pass_bw40_r     <= 1'b0;
      pass_smooth_r   <= 1'b0;
      pass_floor_r    <= '0;
      ready_count_r   <= '0;
    end else begin
      pass_valid_r <= ltf_begin || mtf_begin;
      if (ltf_begin) begin
        pass_r.tag        <= done_info.tag;
        pass_r.n_ltf_log2 <= 2'd1;
        pass_r.nss_m1     <= '0;
        pass_r.qr_bank    <= done_info.qr_bank;
        pass_mtf_r        <= 1'b0;
        pass_exponent_r   <= done_exponent;
        pass_bw40_r       <= done_info.bw40;
        pass_smooth_r     <= done_info.smooth;
        pass_floor_r      <= done_info.sigma2_floor;
      end else if (mtf_begin) begin
        pass_r          <= train_r;
        pass_mtf_r      <= 1'b1;
        pass_exponent_r <= current_exponent_r;
        pass_bw40_r     <= current_bw40_r;
        pass_smooth_r   <= current_smooth_r;
      end

      // a beat written in the cycle the data pass begins is the newer one
      if (ltf_event || (mtf_active && mtf_event)) begin
        ready_count_r <= ready_count(done_info.bw40, done_info.smooth, bin_pos(done_info.bin));
      end else if (mtf_begin) begin
        ready_count_r <= current_done_r ? used_count(current_bw40_r) :
            ready_count(current_bw40_r, current_smooth_r, current_position_r);
      end
    end
  end

  // sweep the pilots once a pass is written
  assign pilot_start = sigma_final || (mtf_begin && current_done_r) ||
                     (mtf_active && mtf_event && done_info.last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilot_busy_r  <= 1'b0;
      pilot_index_r <= '0;
    end else if (pilot_start) begin
      pilot_busy_r  <= 1'b1;
      pilot_index_r <= '0;
    end else if (pilot_read) begin
      pilot_index_r <= pilot_index_r + 1'b1;
      if (pilot_index_r == (pass_bw40_r ? PILOT_IDX_W'(PILOTS_40 - 1) : PILOT_IDX_W'(PILOTS_20 - 1))) begin
        pilot_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilot_valid_r <= 1'b0;
      pilot_r       <= '0;
    end else begin
      pilot_valid_r <= pilot_valid_path;
      if (pilot_valid_path) begin
        pilot_r.mtf   <= pass_mtf_r;
        pilot_r.tag   <= pass_r.tag;
        pilot_r.pilot <= pilot_index_path;
        pilot_r.expo  <= pass_exponent_r;
        pilot_r.h     <= pilot_h_path;
      end
    end
  end

  // estimate the noise variance
  oui_chest_noise u_noise (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (flush),
      .i_difference_valid(difference_valid),
      .i_difference      (difference),
      .i_final           (sigma_final),
      .i_bw40            (pass_bw40_r),
      .o_valid           (noise_valid),
      .o_sigma2          (noise_sigma2)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sigma2_valid <= 1'b0;
      o_sigma2       <= '0;
      o_sigma2_expo  <= '0;
      o_sigma2_floor <= '0;
    end else begin
      o_sigma2_valid <= noise_valid;
      if (noise_valid) begin
        o_sigma2       <= noise_sigma2;
        o_sigma2_expo  <= pass_exponent_r;
        o_sigma2_floor <= pass_floor_r;
      end
    end
  end

  assign o_pass_valid  = pass_valid_r;
  assign o_pass        = pass_r;
  assign o_pass_mtf    = pass_mtf_r;
  assign o_pass_expo   = pass_exponent_r;
  assign o_pass_bw40   = pass_bw40_r;
  assign o_pass_smooth = pass_smooth_r;
  assign o_ready_cnt   = ready_count_r;
  assign o_pil_valid   = pilot_valid_r;
  assign o_pil         = pilot_r;

`ifndef SYNTHESIS
  // oui_sqrd reads at most once every four cycles
  a_read_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_h_rd_en |=> !i_h_rd_en [* 3]);

  // only final tones are read
  a_read_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_h_rd_en |-> (ready_count_r != '0));

  // training beats arrive in bit-reversed bin order
  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push && !in_first) |-> (bin_pos(
      in_beat.bin
  ) > previous_position_r));

  // every used tone of a training symbol arrives
  a_symbol_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (in_valid && in_train && in_beat.last) |=> (used_count_r == used_count(
      in_beat.desc.ctx.bw40
  )));

  // writes stay within the tone plan, at an exponent no finer than the symbol's
  a_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid |-> ({1'b0, done_info.tone} < done_used) && (done_exponent >= done_info.expo));

  // store addresses fit the build before they are cut to the RAM width
  a_store_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (update_write_enable |-> (int'(update_write_tone) < MAX_USED)) and
      (ram_read_enable |-> (int'(ram_read_tone) < MAX_USED)));

  // the count stays within the tone plan
  a_ready_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_count_r <= used_count(
      pass_bw40_r
  ));

  // the pilot sweep ends before the next one starts
  a_pilot_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pilot_start |-> !pilot_busy_r);
`endif

endmodule
