// Error energy accuracy test

// read ERR_ENERGY per block
class oui_test_accuracy extends oui_test;
  localparam int REC_ERR = 25;
  localparam bit [11:0] ERR_ENERGY0 = 12'h080;

  bit bw40;
  bit gi_short;
  bit smooth;
  int nss;
  int modu;
  int len;
  int n_data_read = 0;
  int n_err_read = 0;
  longint energy[4];

  function new();
    super.new("accuracy");
  endfunction

  // Match the use case 2 scenario of test_float.py, with the CFO in whole hertz.
  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    bw40 = arg_bw40(env);
    gi_short = arg_gi_short(env);
    smooth = env.cfg.arg_int("smooth", 0) != 0;
    nss = env.cfg.arg_int("nss", 1);
    modu = env.cfg.arg_int("mod", MOD_QAM64);
    len = env.cfg.arg_int("len", 6);
    env.cfg.auto_cfg = 0;
    foreach (energy[s]) energy[s] = 0;

    // keep the error energy records
    env.model.unused_kinds = '{5, 17, 18, 19, 26, 27, 28};

    // set AGC, noise and configuration
    oui_dpi_scn_agc(1, -1500);
    oui_dpi_scn_noise(-4500);
    oui_dpi_scn_cfg(1, bw40, gi_short, smooth, 'h1800, 32, 16, 32, 3, 64, 'h99);

    // add the packet
    pkt = new;
    pkt.bw40 = bw40;
    pkt.gi_short = gi_short;
    pkt.nss = nss;
    pkt.modu = modu;
    pkt.len = len;
    pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
    pkt.snr_x100 = 3000;
    pkt.level_x100 = -1500;
    pkt.cfo_hz = env.cfg.arg_int("cfo", 0);
    pkt.sfo_ppm_x100 = 0;
    pkt.gap = 400;
    pkt.chan_seed = 1000 + env.cfg.seed;
    pkt.data_seed = 2000 + env.cfg.seed;
    env.add_packet(pkt);
    oui_dpi_scn_gap(400);
  endfunction

  // check the error energies
  task read_energy(oui_env env, bit hdr);
    oui_rec rec;
    bit [31:0] value[4];
    string text;

    // read registers and model record
    for (int s = 0; s < 4; s++) env.read_reg(ERR_ENERGY0 + 12'(4 * s), value[s]);
    n_err_read++;
    rec = env.model.pop_rec(rec_kind_e'(REC_ERR));
    if (rec == null || rec.v.size() < 7) begin
      oui_log::error("accuracy: no error energy record of the model for the block just read");
      return;
    end

    // compare every stream
    if (rec.v[1] != int'(hdr))
      oui_log::error($sformatf(
                     "accuracy: model record of %0s symbol %0d against a %0s block",
                     rec.v[1] ? "header" : "data",
                     rec.v[2],
                     hdr ? "header" : "data"
                     ));
    for (int s = 0; s < 4; s++) begin
      if (value[s] != 32'(rec.v[3+s]))
        oui_log::error($sformatf(
                       "seed %0d %0s symbol %0d: ERR_ENERGY%0d reads %0d, model %0d",
                       env.cfg.seed,
                       hdr ? "header" : "data",
                       rec.v[2],
                       s,
                       value[s],
                       32'(rec.v[3+s])
                       ));
      text = {text, $sformatf(" %0d", value[s])};
    end

    // sum the data symbols
    if (!hdr) begin
      for (int s = 0; s < 4; s++) energy[s] += longint'(value[s]);
      oui_log::info($sformatf("accuracy: data symbol %0d ERR_ENERGY%0s", rec.v[2], text));
      n_data_read++;
    end
  endtask

  // Read the error energy 16 cycles after every block, once it has settled.
  virtual task body(oui_env env);
    int blocks;
    int hdr_blocks;
    void'(env.apb.write(oui_regs::CTRL, {28'd0, smooth, gi_short, bw40, 1'b1}));
    blocks = 0;
    hdr_blocks = 0;
    while (!env.wd.fired) begin
      bit hdr;
      while (env.sb.n_blocks == blocks && !env.wd.fired) env.wait_cycles(1);
      if (env.wd.fired) break;
      hdr = env.sb.n_hdr_blocks != hdr_blocks;
      blocks = env.sb.n_blocks;
      hdr_blocks = env.sb.n_hdr_blocks;
      env.wait_cycles(16);
      read_energy(env, hdr);
    end
  endtask

  // check every data symbol read
  virtual task check(oui_env env);
    if (n_data_read != len)
      oui_log::error(
          $sformatf(
          "accuracy: error energy read after %0d data symbols, the packet has %0d", n_data_read, len
          ));
    oui_log::info($sformatf(
                  "accuracy: seed %0d nss %0d error energy per stream %0d %0d %0d %0d over %0d data symbols",
                  env.cfg.seed,
                  nss,
                  energy[0],
                  energy[1],
                  energy[2],
                  energy[3],
                  n_data_read
                  ));
  endtask
endclass
