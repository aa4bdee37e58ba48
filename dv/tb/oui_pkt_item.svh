// Packet transaction

class oui_pkt_item;

  // channel codes
  localparam int CHAN_IDENTITY = 0;
  localparam int CHAN_FLAT_RAYLEIGH = 1;
  localparam int CHAN_MULTIPATH = 2;
  localparam int CHAN_SAME_COLS = 3;
  localparam int CHAN_UNITARY = 4;

  // Fields where another packet can start. FIELD_LAST covers the last 40 sets.
  localparam int FIELD_PREAMBLE = 0;
  localparam int FIELD_HEADER = 1;
  localparam int FIELD_TRAINING = 2;
  localparam int FIELD_DATA = 3;
  localparam int FIELD_LAST = 4;
  localparam int LAST_SETS = 40;

  rand bit          bw40;
  rand bit          gi_short;
  rand int unsigned nss;
  rand int unsigned modu;
  rand int unsigned len;
  rand int unsigned chan;
  rand int          snr_x100;
  rand int          level_x100;
  rand int          cfo_hz;
  rand int          sfo_ppm_x100;
  rand int unsigned gap;
  rand int unsigned delay_ns;
  rand int unsigned snr_band;
  int unsigned      max_len       = 6;
  int               cfo_ltf_hz    = 0;
  int unsigned      chan_seed;
  int unsigned      data_seed;

  // channel column gain per transmit antenna, 1000 for unity
  int               tx_gain_x1000[NUM_ANT] = '{default: 1000};

  // header return plan
  hdr_timing_e      hdr_timing    = HDR_AFTER;
  int               hdr_delay     = 40;
  bit               hdr_bad       = 0;
  bit               hdr_may_fail  = 0;
  int               overlap       = 0;

  // index in the scenario
  int               index         = -1;
  int               p0            = -1;

  // keep within the build
  constraint c_build {
    nss inside {[1 : MAX_STREAMS]};
    !BW40_EN -> !bw40;
    modu inside {[0 : 3]};
  }

  // favour short packets
  constraint c_size {
    len inside {[1 : max_len]};
    max_len > 40 ->
    len dist {
      [1 : 8] :/ 60,
      [9 : 40] :/ 30,
      [41 : max_len] :/ 10
    };
    max_len > 8 && max_len <= 40 ->
    len dist {
      [1 : 8] :/ 70,
      [9 : max_len] :/ 30
    };
    gap dist {
      [ 16 :  299] :/ 15,
      [300 : 1200] :/ 85
    };
  }

  // Draw the SNR from three bands, for a header often lost, a marginal one and a clean one.
  constraint c_channel {
    chan dist {
      CHAN_IDENTITY := 10,
      CHAN_FLAT_RAYLEIGH := 20,
      CHAN_MULTIPATH := 45,
      CHAN_SAME_COLS := 5,
      CHAN_UNITARY := 20
    };
    snr_band dist {
      0 := 10,
      1 := 20,
      2 := 70
    };
    snr_band == 0 -> snr_x100 inside {[300 : 999]};
    snr_band == 1 -> snr_x100 inside {[1000 : 1999]};
    snr_band == 2 -> snr_x100 inside {[2000 : 4000]};
    level_x100 inside {[-2400 : -1200]};
    cfo_hz inside {[-295000 : 295000]};
    sfo_ppm_x100 inside {[-5000 : 5000]};
    delay_ns inside {[10 : 100]};
  }

  function void post_randomize();
    chan_seed = $urandom();
    data_seed = $urandom();
  endfunction

  // set a plain packet
  function void set(bit bw40_in, bit gi_short_in, int nss_in, int modu_in, int len_in);
    bw40 = bw40_in;
    gi_short = gi_short_in;
    nss = nss_in;
    modu = modu_in;
    len = len_in;
    chan = CHAN_UNITARY;
    snr_x100 = 3500;
    level_x100 = -1800;
    cfo_hz = 0;
    sfo_ppm_x100 = 0;
    gap = 600;
    chan_seed = $urandom();
    data_seed = $urandom();
  endfunction

  // Count sets from the STF to a field. FIELD_LAST gives the end of the data.
  function int field_start(int field);
    int n_ltf;
    int data_start;
    n_ltf = (nss > 2) ? 4 : nss;
    data_start = LTF_LEN * 3 + MTF_START + MTF_LEN * n_ltf;
    case (field)
      FIELD_PREAMBLE: return 0;
      FIELD_HEADER:   return LTF_LEN * 3 + HDR_START;
      FIELD_TRAINING: return LTF_LEN * 3 + MTF_START;
      FIELD_DATA:     return data_start;
      default:        return data_start + len * ((gi_short ? GI_SHORT : GI_LONG) + FFT_N);
    endcase
  endfunction

  // find the overlapped field
  function int overlap_field(oui_pkt_item prev);
    if (overlap < prev.field_start(FIELD_HEADER)) return FIELD_PREAMBLE;
    if (overlap < prev.field_start(FIELD_TRAINING)) return FIELD_HEADER;
    if (overlap < prev.field_start(FIELD_DATA)) return FIELD_TRAINING;
    if (overlap < prev.field_start(FIELD_LAST) - LAST_SETS) return FIELD_DATA;
    return FIELD_LAST;
  endfunction

  function string describe();
    string gains;
    gains = "";
    foreach (tx_gain_x1000[t])
    if (tx_gain_x1000[t] != 1000)
      gains = {gains, $sformatf(" tx%0d gain %0.3f", t, real'(tx_gain_x1000[t]) / 1000.0)};
    return {$sformatf(
        "pkt %0d: %0s MHz %0s GI nss %0d mod %0d len %0d chan %0d snr %0.2f dB level %0.2f dBFS cfo %0d Hz (+%0d at LTF) sfo %0.2f ppm gap %0d",
        index,
        bw40 ? "40" : "20",
        gi_short ? "0.4us" : "0.8us",
        nss,
        modu,
        len,
        chan,
        real'(snr_x100) / 100.0,
        real'(level_x100) / 100.0,
        cfo_hz,
        cfo_ltf_hz,
        real'(sfo_ppm_x100) / 100.0,
        gap
    ), gains};
  endfunction

endclass
