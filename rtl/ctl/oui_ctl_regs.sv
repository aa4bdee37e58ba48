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
    input  logic                                i_hdr_wait,
    input  logic                                i_gain_lock,
    input  logic                                i_llr_pending,
    // events
    input  logic                                i_end_valid,
    input  logic        [      TAG_W-1:0]       i_end_tag,
    input  end_cause_e                          i_end_cause,
    input  logic                                i_hdr_accept,
    input  logic        [      TAG_W-1:0]       i_hdr_tag,
    input  hdr_info_t                           i_hdr_info,
    input  logic                                i_hdr_discard,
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

  localparam int NUM_ERR_REGS = 4;

  // APB
  logic                                pready_r;
  logic        [           31:0]       prdata_r;
  logic                                pslverr_r;
  logic                                setup;
  logic                                access;
  logic                                write;
  reg_addr_e                           addr;
  logic                                mapped;
  logic        [           31:0]       rdata;
  logic        [           31:0]       wmask;
  logic        [      IRQ_W-1:0]       wbits;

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
  logic                                last_pkt_valid_r;
  logic        [      TAG_W-1:0]       last_pkt_tag_r;
  end_cause_e                          last_pkt_cause_r;
  logic                                last_hdr_valid_r;
  logic        [      TAG_W-1:0]       last_hdr_tag_r;
  hdr_info_t                           last_hdr_r;
  logic        [           31:0]       sync_power_r;
  logic signed [      NCO_W-1:0]       coarse_freq_r;
  logic signed [      NCO_W-1:0]       fine_freq_r;
  logic        [MAX_STREAMS-1:0][31:0] err_energy_r;
  logic        [           31:0]       err_word         [NUM_ERR_REGS];

  // counters and interrupt
  logic        [      CNT_W-1:0]       drop_cnt_r;
  logic        [      CNT_W-1:0]       discard_cnt_r;
  logic        [      CNT_W-1:0]       clip_cnt_r;
  logic        [            2:0]       cnt_clear;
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
  function automatic logic [CNT_W-1:0] count_step(logic [CNT_W-1:0] value, logic inc, logic clear);
    if (clear) return inc ? CNT_W'(1) : '0;
    if (inc && (value != '1)) return value + 1'b1;
    return value;
  endfunction

  assign setup = i_apb_psel && !i_apb_penable;
  assign access = i_apb_psel && i_apb_penable && pready_r;
  assign write = access && i_apb_pwrite;
  assign addr = reg_addr_e'(i_apb_paddr[11:2]);
  assign wmask = {
    {8{i_apb_pstrb[3]}}, {8{i_apb_pstrb[2]}}, {8{i_apb_pstrb[1]}}, {8{i_apb_pstrb[0]}}
  };
  assign wbits = i_apb_pwdata[IRQ_W-1:0] & wmask[IRQ_W-1:0];

  // read error energy as zero above the build's streams
  always_comb begin
    for (int s = 0; s < NUM_ERR_REGS; s++) begin
      err_word[s] = (s < MAX_STREAMS) ? err_energy_r[s%MAX_STREAMS] : '0;
    end
  end

  // decode the address and select the read data
  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    unique case (addr)
      REG_ID:            rdata = ID_VALUE;
      REG_VERSION:       rdata = VERSION_VALUE;
      REG_BUILD: begin
        rdata[2:0]   = 3'(MAX_STREAMS);
        rdata[4]     = BW40_EN;
        rdata[25:16] = 10'(LLR_BUF_DEPTH);
      end
      REG_CTRL:          rdata[3:0] = ctrl_r;
      REG_DET_THR:       rdata[15:0] = det_thr_r;
      REG_PLATEAU_LEN:   rdata[7:0] = plateau_len_r;
      REG_RESTART_RATIO: rdata[3:0] = restart_ratio_r;
      REG_AGC_SETTLE:    rdata[15:0] = agc_settle_r;
      REG_SIGMA2_FLOOR:  rdata[FLOOR_W-1:0] = sigma2_floor_r;
      REG_LLR_SCALE:     rdata[SCALE_W-1:0] = llr_scale_r;
      REG_LOOP_GAIN:     rdata[7:0] = loop_gain_r;
      REG_STATUS:        rdata[3:0] = {i_llr_pending, i_gain_lock, i_hdr_wait, i_busy};
      REG_LAST_PKT: begin
        rdata[3:0] = last_pkt_tag_r;
        rdata[6:4] = last_pkt_cause_r;
        rdata[8]   = last_pkt_valid_r;
      end
      REG_LAST_HDR: begin
        rdata[2:0]   = last_hdr_r.nss;
        rdata[5:4]   = last_hdr_r.modu;
        rdata[19:8]  = last_hdr_r.len;
        rdata[27:24] = last_hdr_tag_r;
        rdata[31]    = last_hdr_valid_r;
      end
      REG_SYNC_POWER:    rdata = sync_power_r;
      REG_COARSE_FREQ:   rdata = 32'(coarse_freq_r);
      REG_FINE_FREQ:     rdata = 32'(fine_freq_r);
      REG_IRQ_STATUS:    rdata[IRQ_W-1:0] = irq_status_r;
      REG_IRQ_ENABLE:    rdata[IRQ_W-1:0] = irq_enable_r;
      REG_DROP_CNT:      rdata[CNT_W-1:0] = drop_cnt_r;
      REG_DISCARD_CNT:   rdata[CNT_W-1:0] = discard_cnt_r;
      REG_CLIP_CNT:      rdata[CNT_W-1:0] = clip_cnt_r;
      REG_CNT_CLEAR:     rdata = '0;
      REG_ERR_ENERGY0:   rdata = err_word[0];
      REG_ERR_ENERGY1:   rdata = err_word[1];
      REG_ERR_ENERGY2:   rdata = err_word[2];
      REG_ERR_ENERGY3:   rdata = err_word[3];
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
      prdata_r  <= (setup && !i_apb_pwrite) ? rdata : '0;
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
      unique case (addr)
        REG_CTRL: ctrl_r <= 4'(lane_write(32'(ctrl_r), i_apb_pwdata, wmask));
        REG_DET_THR: det_thr_r <= 16'(lane_write(32'(det_thr_r), i_apb_pwdata, wmask));
        REG_PLATEAU_LEN: plateau_len_r <= 8'(lane_write(32'(plateau_len_r), i_apb_pwdata, wmask));
        REG_RESTART_RATIO:
        restart_ratio_r <= 4'(lane_write(32'(restart_ratio_r), i_apb_pwdata, wmask));
        REG_AGC_SETTLE: agc_settle_r <= 16'(lane_write(32'(agc_settle_r), i_apb_pwdata, wmask));
        REG_SIGMA2_FLOOR:
        sigma2_floor_r <= FLOOR_W'(lane_write(32'(sigma2_floor_r), i_apb_pwdata, wmask));
        REG_LLR_SCALE: llr_scale_r <= SCALE_W'(lane_write(32'(llr_scale_r), i_apb_pwdata, wmask));
        REG_LOOP_GAIN: loop_gain_r <= 8'(lane_write(32'(loop_gain_r), i_apb_pwdata, wmask));
        REG_IRQ_ENABLE: irq_enable_r <= IRQ_W'(lane_write(32'(irq_enable_r), i_apb_pwdata, wmask));
        default: ;
      endcase
    end
  end

  // capture packet and sync status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_pkt_valid_r <= 1'b0;
      last_pkt_tag_r   <= '0;
      last_pkt_cause_r <= CAUSE_COMPLETED;
      last_hdr_valid_r <= 1'b0;
      last_hdr_tag_r   <= '0;
      last_hdr_r       <= '0;
      sync_power_r     <= '0;
      coarse_freq_r    <= '0;
      fine_freq_r      <= '0;
      err_energy_r     <= '0;
    end else begin
      if (i_end_valid) begin
        last_pkt_valid_r <= 1'b1;
        last_pkt_tag_r   <= i_end_tag;
        last_pkt_cause_r <= i_end_cause;
      end
      if (i_hdr_accept) begin
        last_hdr_valid_r <= 1'b1;
        last_hdr_tag_r   <= i_hdr_tag;
        last_hdr_r       <= i_hdr_info;
      end
      if (i_det_valid) sync_power_r <= i_sync_power;
      if (i_tim_valid) coarse_freq_r <= i_coarse_freq;
      if (i_fine_valid) fine_freq_r <= i_fine_freq;
      if (i_err_valid) err_energy_r <= i_err_energy;
    end
  end

  // count events
  assign cnt_clear = (write && (addr == REG_CNT_CLEAR)) ? wbits[2:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_cnt_r    <= '0;
      discard_cnt_r <= '0;
      clip_cnt_r    <= '0;
    end else begin
      drop_cnt_r    <= count_step(drop_cnt_r, i_tb_drop, cnt_clear[CLR_DROP]);
      discard_cnt_r <= count_step(discard_cnt_r, i_hdr_discard, cnt_clear[CLR_DISCARD]);
      clip_cnt_r    <= count_step(clip_cnt_r, i_smp_clip, cnt_clear[CLR_CLIP]);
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
    irq_event[IRQ_HDR_DISCARD] = i_hdr_discard;
    irq_event[IRQ_SMP_ERR] = i_smp_err;
    irq_event[IRQ_LLR_OVF] = i_llr_overflow;
  end

  assign irq_clear = (write && (addr == REG_IRQ_STATUS)) ? wbits[IRQ_W-1:0] : '0;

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
