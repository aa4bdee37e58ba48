// LLR stream monitor with backpressure

class oui_llr_monitor;

  virtual oui_llr_if  vif;
  oui_tb_cfg          cfg;
  oui_scoreboard      sb;
  oui_latency_monitor lat;
  oui_hdr_agent       hdr;

  // backpressure state
  int                 run_left  = 0;
  bit                 run_ready = 1;

  int                 n_beats   = 0;
  int                 n_stall   = 0;

  // test hold on TREADY
  bit                 hold      = 0;

  function new(virtual oui_llr_if vif, oui_tb_cfg cfg, oui_scoreboard sb, oui_latency_monitor lat,
               oui_hdr_agent hdr);
    this.vif = vif;
    this.cfg = cfg;
    this.sb = sb;
    this.lat = lat;
    this.hdr = hdr;
    vif.tready = 1'b0;
  endfunction

  // draw the next TREADY
  function bit next_ready();
    int depth;
    depth = LLR_BUF_DEPTH;
    if (hold) return 1'b0;
    case (cfg.bp)
      BP_NONE:  return 1'b1;
      BP_LIGHT: return $urandom_range(99) >= 10;

      // alternate runs and short stalls
      BP_BUFFER: begin
        if (run_left == 0) begin
          run_ready = !run_ready;
          run_left  = run_ready ? $urandom_range(400, 40) : $urandom_range(depth / 4, 4);
        end
        run_left--;
        return run_ready ? ($urandom_range(99) >= 20) : 1'b0;
      end

      // Stall data beats heavily and pass header beats, to keep the header deadline.
      default: begin
        if (vif.tvalid && vif.tuser[LLR_USER_W-TAG_W-1]) return 1'b1;
        return $urandom_range(99) < 5;
      end
    endcase
  endfunction

  function void tick(longint now, bit rst_n_next);
    // collect the transfers
    while (vif.xfer_q.size() > 0) begin
      logic [LLR_DATA_W+LLR_USER_W:0] raw;
      llr_beat_s beat;
      raw = vif.xfer_q.pop_front();
      beat.data = raw[LLR_DATA_W-1:0];
      beat.user = raw[LLR_DATA_W+LLR_USER_W-1:LLR_DATA_W];
      beat.last = raw[LLR_DATA_W+LLR_USER_W];
      beat.cycle = now;
      n_beats++;
      oui_log::debug($sformatf("LLR beat %0s", beat_text(beat)));
      hdr.put_actual(beat);
      lat.put_actual(beat);
      sb.put_actual(beat);
    end

    // drive TREADY
    vif.tready = rst_n_next ? next_ready() : 1'($urandom());
    if (!vif.tready) n_stall++;
  endfunction

endclass
