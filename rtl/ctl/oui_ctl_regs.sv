// APB4 registers, status and interrupt

module oui_ctl_regs
  import oui_pkg::*;
  import oui_ctl_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // APB4
    input  logic                                i_apb_psel,
    input  logic                                i_apb_penable,
    input  logic                                i_apb_pwrite,
    input  logic        [           11:0]       i_apb_paddr,
    input  logic        [           31:0]       i_apb_pwdata,
    input  logic        [            3:0]       i_apb_pstrb,
    output logic        [           31:0]       o_apb_prdata,
    output logic                                o_apb_pready,
    output logic                                o_apb_pslverr,
    // configuration
    output cfg_t                                o_cfg,
    // live status
    input  logic                                i_busy,
    input  logic                                i_header_wait,
    input  logic                                i_gain_lock,
    input  logic                                i_llr_pending,
    // events
    input  logic                                i_end_valid,
    input  logic        [      TAG_W-1:0]       i_end_tag,
    input  end_cause_e                          i_end_cause,
    input  logic                                i_header_accept,
    input  logic        [      TAG_W-1:0]       i_header_tag,
    input  hdr_info_t                           i_header_info,
    input  logic                                i_header_discard,
    input  logic                                i_det_valid,
    input  logic                                i_tim_valid,
    input  logic                                i_fine_valid,
    input  logic        [           31:0]       i_sync_power,
    input  logic signed [      NCO_W-1:0]       i_coarse_freq,
    input  logic signed [      NCO_W-1:0]       i_fine_freq,
    input  logic                                i_err_valid,
    input  logic        [MAX_STREAMS-1:0][31:0] i_err_energy,
    input  logic                                i_tb_drop,
    input  logic                                i_smp_err,
    input  logic                                i_smp_clip,
    input  logic                                i_llr_overflow,
    // interrupt
    output logic                                o_irq
);

  localparam int NUM_ERROR_REGS = 4;

  // APB
  logic                                pready_r;
  logic        [           31:0]       prdata_r;
  logic                                pslverr_r;
  logic                                setup;
  logic                                access;
  logic                                write;
  reg_addr_e                           address;
  logic                                mapped;
  logic        [           31:0]       read_data;
  logic        [           31:0]       write_mask;
  logic        [      IRQ_W-1:0]       write_bits;

  // configuration
  logic        [            3:0]       ctrl_r;
  logic        [           15:0]       det_thr_r;
  logic        [            7:0]       plateau_len_r;
  logic        [            3:0]       restart_ratio_r;
  logic        [           15:0]       agc_settle_r;
  logic        [    FLOOR_W-1:0]       sigma2_floor_r;
  logic        [    SCALE_W-1:0]       llr_scale_r;
  logic        [            7:0]       loop_gain_r;

  // status
  logic                                last_packet_valid_r;
  logic        [      TAG_W-1:0]       last_packet_tag_r;
  end_cause_e                          last_packet_cause_r;
  logic                                last_header_valid_r;
  logic        [      TAG_W-1:0]       last_header_tag_r;
  hdr_info_t                           last_header_r;
  logic        [           31:0]       sync_power_r;
  logic signed [      NCO_W-1:0]       coarse_freq_r;
  logic signed [      NCO_W-1:0]       fine_freq_r;
  logic        [MAX_STREAMS-1:0][31:0] error_energy_r;
  logic        [           31:0]       error_word          [NUM_ERROR_REGS];

  // counters and interrupt
  logic        [    COUNT_W-1:0]       drop_count_r;
  logic        [    COUNT_W-1:0]       discard_count_r;
  logic        [    COUNT_W-1:0]       clip_count_r;
  logic        [            2:0]       count_clear;
  logic        [      IRQ_W-1:0]       irq_status_r;
  logic        [      IRQ_W-1:0]       irq_enable_r;
  logic        [      IRQ_W-1:0]       irq_event;
  logic        [      IRQ_W-1:0]       irq_clear;
  logic                                irq_r;

  // byte-lane write of one register
  function automatic logic [31:0] lane_write(logic [31:0] old, logic [31:0] data,
                                             logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // saturating event counter, the event wins over a clear
  function automatic logic [COUNT_W-1:0] count_step(logic [COUNT_W-1:0] value, logic increment,
                                                    logic clear);
    if (clear) return increment ? COUNT_W'(1) : '0;
    if (increment && (value != '1)) return value + 1'b1;
    return value;
  endfunction

  assign setup = i_apb_psel && !i_apb_penable;
  assign access = i_apb_psel && i_apb_penable && pready_r;
  assign write = access && i_apb_pwrite;
  assign address = reg_addr_e'(i_apb_paddr[11:2]);
  assign write_mask = {
    {8{i_apb_pstrb[3]}}, {8{i_apb_pstrb[2]}}, {8{i_apb_pstrb[1]}}, {8{i_apb_pstrb[0]}}
  };
  assign write_bits = i_apb_pwdata[IRQ_W-1:0] & write_mask[IRQ_W-1:0];

  // read error energy as zero above the build's streams
  always_comb begin
    for (int s = 0; s < NUM_ERROR_REGS; s++) begin
      error_word[s] = (s < MAX_STREAMS) ? error_energy_r[s%MAX_STREAMS] : '0;
    end
  end

  // decode the address and select the read data
  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    unique case (address)
      REG_ID:            read_data = ID_VALUE;
      REG_VERSION:       read_data = VERSION_VALUE;
      REG_BUILD: begin
        read_data[2:0]   = 3'(MAX_STREAMS);
        read_data[4]     = BW40_EN;
        read_data[25:16] = 10'(LLR_BUF_DEPTH);
      end
      REG_CTRL:          read_data[3:0] = ctrl_r;
      REG_DET_THR:       read_data[15:0] = det_thr_r;
      REG_PLATEAU_LEN:   read_data[7:0] = plateau_len_r;
      REG_RESTART_RATIO: read_data[3:0] = restart_ratio_r;
      REG_AGC_SETTLE:    read_data[15:0] = agc_settle_r;
      REG_SIGMA2_FLOOR:  read_data[FLOOR_W-1:0] = sigma2_floor_r;
      REG_LLR_SCALE:     read_data[SCALE_W-1:0] = llr_scale_r;
      REG_LOOP_GAIN:     read_data[7:0] = loop_gain_r;
      REG_STATUS:        read_data[3:0] = {i_llr_pending, i_gain_lock, i_header_wait, i_busy};
      REG_LAST_PKT: begin
        read_data[3:0] = last_packet_tag_r;
        read_data[6:4] = last_packet_cause_r;
        read_data[8]   = last_packet_valid_r;
      end
      REG_LAST_HDR: begin
        read_data[2:0]   = last_header_r.nss;
        read_data[5:4]   = last_header_r.modu;
        read_data[19:8]  = last_header_r.len;
        read_data[27:24] = last_header_tag_r;
        read_data[31]    = last_header_valid_r;
      end
      REG_SYNC_POWER:    read_data = sync_power_r;
      REG_COARSE_FREQ:   read_data = 32'(coarse_freq_r);
      REG_FINE_FREQ:     read_data = 32'(fine_freq_r);
      REG_IRQ_STATUS:    read_data[IRQ_W-1:0] = irq_status_r;
      REG_IRQ_ENABLE:    read_data[IRQ_W-1:0] = irq_enable_r;
      REG_DROP_CNT:      read_data[COUNT_W-1:0] = drop_count_r;
      REG_DISCARD_CNT:   read_data[COUNT_W-1:0] = discard_count_r;
      REG_CLIP_CNT:      read_data[COUNT_W-1:0] = clip_count_r;
      REG_CNT_CLEAR:     read_data = '0;
      REG_ERR_ENERGY0:   read_data = error_word[0];
      REG_ERR_ENERGY1:   read_data = error_word[1];
      REG_ERR_ENERGY2:   read_data = error_word[2];
      REG_ERR_ENERGY3:   read_data = error_word[3];
      default:           mapped = 1'b0;
    endcase
  end

  // drive the APB response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r  <= 1'b1;
      prdata_r  <= (setup && !i_apb_pwrite) ? read_data : '0;
      pslverr_r <= setup && !mapped;
    end
  end

  // write the configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r          <= {1'b0, 1'b1, BW40_EN, 1'b1};
      det_thr_r       <= DET_THR_RESET;
      plateau_len_r   <= PLATEAU_LEN_RESET;
      restart_ratio_r <= RESTART_RATIO_RESET;
      agc_settle_r    <= AGC_SETTLE_RESET;
      sigma2_floor_r  <= SIGMA2_FLOOR_RESET;
      llr_scale_r     <= LLR_SCALE_RESET;
      loop_gain_r     <= LOOP_GAIN_RESET;
      irq_enable_r    <= '0;
    end else if (write) begin
      unique case (address)
        REG_CTRL: ctrl_r <= 4'(lane_write(32'(ctrl_r), i_apb_pwdata, write_mask));
        REG_DET_THR: det_thr_r <= 16'(lane_write(32'(det_thr_r), i_apb_pwdata, write_mask));
        REG_PLATEAU_LEN:
        plateau_len_r <= 8'(lane_write(32'(plateau_len_r), i_apb_pwdata, write_mask));
        REG_RESTART_RATIO:
        restart_ratio_r <= 4'(lane_write(32'(restart_ratio_r), i_apb_pwdata, write_mask));
        REG_AGC_SETTLE:
        agc_settle_r <= 16'(lane_write(32'(agc_settle_r), i_apb_pwdata, write_mask));
        REG_SIGMA2_FLOOR:
        sigma2_floor_r <= FLOOR_W'(lane_write(32'(sigma2_floor_r), i_apb_pwdata, write_mask));
        REG_LLR_SCALE:
        llr_scale_r <= SCALE_W'(lane_write(32'(llr_scale_r), i_apb_pwdata, write_mask));
        REG_LOOP_GAIN: loop_gain_r <= 8'(lane_write(32'(loop_gain_r), i_apb_pwdata, write_mask));
        REG_IRQ_ENABLE:
        irq_enable_r <= IRQ_W'(lane_write(32'(irq_enable_r), i_apb_pwdata, write_mask));
        default: ;
      endcase
    end
  end

  // capture packet and sync status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_packet_valid_r <= 1'b0;
      last_packet_tag_r   <= '0;
      last_packet_cause_r <= CAUSE_COMPLETED;
      last_header_valid_r <= 1'b0;
      last_header_tag_r   <= '0;
      last_header_r       <= '0;
      sync_power_r        <= '0;
      coarse_freq_r       <= '0;
      fine_freq_r         <= '0;
      error_energy_r      <= '0;
    end else begin
      if (i_end_valid) begin
        last_packet_valid_r <= 1'b1;
        last_packet_tag_r   <= i_end_tag;
        last_packet_cause_r <= i_end_cause;
      end
      if (i_header_accept) begin
        last_header_valid_r <= 1'b1;
        last_header_tag_r   <= i_header_tag;
        last_header_r       <= i_header_info;
      end
      if (i_det_valid) sync_power_r <= i_sync_power;
      if (i_tim_valid) coarse_freq_r <= i_coarse_freq;
      if (i_fine_valid) fine_freq_r <= i_fine_freq;
      if (i_err_valid) error_energy_r <= i_err_energy;
    end
  end

  // count events
  assign count_clear = (write && (address == REG_CNT_CLEAR)) ? write_bits[2:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_count_r    <= '0;
      discard_count_r <= '0;
      clip_count_r    <= '0;
    end else begin
      drop_count_r    <= count_step(drop_count_r, i_tb_drop, count_clear[CLEAR_DROP]);
      discard_count_r <= count_step(discard_count_r, i_header_discard, count_clear[CLEAR_DISCARD]);
      clip_count_r    <= count_step(clip_count_r, i_smp_clip, count_clear[CLEAR_CLIP]);
    end
  end

  // set and clear interrupt status, an event wins over a clear
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_DONE] = i_end_valid && (i_end_cause == CAUSE_COMPLETED);
    irq_event[IRQ_ABORT]       = i_end_valid && (i_end_cause != CAUSE_COMPLETED) &&
        (i_end_cause != CAUSE_FALSE_ALARM);
    irq_event[IRQ_FALSE_ALARM] = i_end_valid && (i_end_cause == CAUSE_FALSE_ALARM);
    irq_event[IRQ_OVERFLOW] = i_tb_drop;
    irq_event[IRQ_HDR_DISCARD] = i_header_discard;
    irq_event[IRQ_SMP_ERR] = i_smp_err;
    irq_event[IRQ_LLR_OVF] = i_llr_overflow;
  end

  assign irq_clear = (write && (address == REG_IRQ_STATUS)) ? write_bits[IRQ_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_event;
      irq_r        <= |(irq_status_r & irq_enable_r);
    end
  end

  // drive the outputs
  assign o_apb_prdata        = prdata_r;
  assign o_apb_pready        = pready_r;
  assign o_apb_pslverr       = pslverr_r;
  assign o_irq               = irq_r;

  assign o_cfg.enable        = ctrl_r[0];
  assign o_cfg.bw40          = ctrl_r[1];
  assign o_cfg.gi_short      = ctrl_r[2];
  assign o_cfg.smooth        = ctrl_r[3];
  assign o_cfg.det_thr       = det_thr_r;
  assign o_cfg.plateau_len   = plateau_len_r;
  assign o_cfg.sigma2_floor  = sigma2_floor_r;
  assign o_cfg.llr_scale     = llr_scale_r;
  assign o_cfg.restart_ratio = restart_ratio_r;
  assign o_cfg.agc_settle    = agc_settle_r;
  assign o_cfg.loop_gain     = loop_gain_r;

`ifndef SYNTHESIS
  // APB4 protocol seen by the slave
  a_apb_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_apb_psel && i_apb_penable) |-> $past(
      i_apb_psel && !i_apb_penable
  ));
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_apb_psel && i_apb_penable) |-> $stable(
      {i_apb_paddr, i_apb_pwrite}
  ));
  a_apb_write_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_apb_psel && i_apb_penable && i_apb_pwrite) |-> $stable(
      {i_apb_pwdata, i_apb_pstrb}
  ));
  a_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_apb_pready);
`endif

endmodule
