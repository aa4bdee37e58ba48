// Ouidah-RX shared types

`ifndef OUI_MAX_STREAMS
`define OUI_MAX_STREAMS 4
`endif
`ifndef OUI_BW40_EN
`define OUI_BW40_EN 1
`endif

package oui_pkg;

  // build parameters
  localparam int MAX_STREAMS = `OUI_MAX_STREAMS;
  localparam bit BW40_EN = 1'(`OUI_BW40_EN);

  // array sizes
  localparam int NUM_ANT = 4;
  localparam int FFT_N = 128;
  localparam int BIN_W = 7;
  localparam int STREAM_W = 2;
  localparam int NSS_W = 2;
  localparam int TAG_W = 4;
  localparam int SYM_IDX_W = 12;
  localparam int LEN_W = 12;
  localparam int SMP_IDX_W = 16;

  // tone plans
  localparam int USED_40 = 114;
  localparam int USED_20 = 56;
  localparam int DATA_40 = 108;
  localparam int DATA_20 = 52;
  localparam int PILOTS_40 = 6;
  localparam int PILOTS_20 = 4;
  localparam int MAX_USED = BW40_EN ? USED_40 : USED_20;
  localparam int MAX_DATA = BW40_EN ? DATA_40 : DATA_20;
  localparam int MAX_PILOTS = BW40_EN ? PILOTS_40 : PILOTS_20;
  localparam int USED_IDX_W = 7;
  localparam int PILOT_IDX_W = 3;
  localparam int TONE_NUM_W = 7;

  // packet timing in samples from the first sample of the first long symbol
  localparam int LTF_LEN = 128;
  localparam int HDR_START = 256;
  localparam int HDR_LEN = 160;
  localparam int MTF_START = 576;
  localparam int MTF_LEN = 160;
  localparam int GI_LONG = 32;
  localparam int GI_SHORT = 16;
  localparam int WIN_BACKOFF = 4;
  localparam int FINE_CFO_LAND = 264;
  localparam int HDR_DEADLINE_CYCLES = 160;
  localparam int SMP_PERIOD = 10;

  // datapath widths
  localparam int SMP_W = 12;
  localparam int TONE_W = 16;
  localparam int EXP_W = 4;
  localparam int H_W = 16;
  localparam int H_COLS = MAX_STREAMS;
  localparam int Q_W = 16;
  localparam int R_W = 18;
  localparam int SNR_W = 16;
  localparam int LLR_W = 6;
  localparam int LLR_PER_BEAT = 6;
  localparam int LLR_DATA_W = LLR_W * LLR_PER_BEAT;
  localparam int LLR_BUF_DEPTH = 2 * MAX_STREAMS * MAX_DATA;
  localparam int CREDIT_W = $clog2(LLR_BUF_DEPTH + 1);
  localparam int NUM_R_OFF = MAX_STREAMS * (MAX_STREAMS - 1) / 2;
  localparam int QR_BANKS = 2;
  localparam int NCO_W = 24;
  localparam int ANGLE_W = 16;
  localparam int FLOOR_W = 16;
  localparam int SCALE_W = 8;

  // samples
  typedef struct packed {
    logic signed [SMP_W-1:0] re;
    logic signed [SMP_W-1:0] im;
  } smp_t;

  typedef smp_t [NUM_ANT-1:0] smp_set_t;

  // enumerations
  typedef enum logic [2:0] {
    SYM_LTF  = 3'd0,
    SYM_HDR  = 3'd1,
    SYM_MTF  = 3'd2,
    SYM_DATA = 3'd3
  } sym_kind_e;

  typedef enum logic [1:0] {
    MOD_BPSK  = 2'd0,
    MOD_QPSK  = 2'd1,
    MOD_QAM16 = 2'd2,
    MOD_QAM64 = 2'd3
  } mod_e;

  // per-packet context captured at detection
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic               bw40;
    logic               gi_short;
    logic               smooth;
    logic [FLOOR_W-1:0] sigma2_floor;
    logic [SCALE_W-1:0] llr_scale;
  } pkt_ctx_t;

  // symbol descriptor, travels with the symbol through every unit
  typedef struct packed {
    pkt_ctx_t             ctx;
    sym_kind_e            kind;
    logic [SYM_IDX_W-1:0] idx;
    logic [SMP_IDX_W-1:0] win;
    logic signed [1:0]    slip;
    logic [NSS_W-1:0]     nss_m1;
    mod_e                 modu;
    logic                 last;
    logic                 qr_bank;
  } sym_desc_t;

  // QR bank held by a symbol waiting in the tone buffer or being detected
  typedef struct packed {
    logic             valid;
    logic             bank;
    logic [TAG_W-1:0] tag;
  } bank_hold_t;

  // training complete, sent once the header is accepted and the last MTF flush has started
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [1:0]       n_ltf_log2;
    logic [NSS_W-1:0] nss_m1;
    logic             qr_bank;
  } train_done_t;

  // FFT output
  typedef struct packed {
    logic signed [TONE_W-1:0] re;
    logic signed [TONE_W-1:0] im;
  } tone_t;

  typedef tone_t [NUM_ANT-1:0] tone_word_t;

  typedef struct packed {
    sym_desc_t        desc;
    logic [EXP_W-1:0] expo;
    logic [BIN_W-1:0] bin;
    logic             first;
    logic             last;
    tone_word_t       data;
  } tone_beat_t;

  // channel estimate, one word per used tone
  typedef struct packed {
    logic signed [H_W-1:0] re;
    logic signed [H_W-1:0] im;
  } h_t;

  typedef h_t [H_COLS-1:0][NUM_ANT-1:0] h_word_t;

  // pilot channel handed to the tracker
  typedef struct packed {
    logic                   mtf;
    logic [TAG_W-1:0]       tag;
    logic [PILOT_IDX_W-1:0] pilot;
    logic [EXP_W-1:0]       expo;
    h_word_t                h;
  } pilot_h_t;

  // QR store word, one per used tone, columns in layer order
  typedef struct packed {
    logic signed [Q_W-1:0] re;
    logic signed [Q_W-1:0] im;
  } q_t;

  typedef struct packed {
    logic signed [R_W-1:0] re;
    logic signed [R_W-1:0] im;
  } r_t;

  typedef struct packed {
    q_t [MAX_STREAMS-1:0][NUM_ANT-1:0]    q;
    logic [MAX_STREAMS-1:0][R_W-1:0]      r_diag;
    logic [MAX_STREAMS-1:0][R_W-1:0]      r_gain;
    r_t [NUM_R_OFF-1:0]                   r_off;
    logic [MAX_STREAMS-1:0][STREAM_W-1:0] order;
    logic [MAX_STREAMS-1:0][SNR_W-1:0]    snr;
  } qr_word_t;

  // per-pass results of oui_sqrd
  localparam int SNR_SHIFT_W = 7;

  typedef struct packed {
    logic [TAG_W-1:0]              tag;
    logic                          mtf;
    logic [NSS_W-1:0]              nss_m1;
    logic [EXP_W-1:0]              h_expo;
    logic signed [SNR_SHIFT_W-1:0] snr_shift;
  } qr_info_t;

  // per-symbol tracking correction
  typedef struct packed {
    logic [TAG_W-1:0]          tag;
    sym_kind_e                 kind;
    logic [SYM_IDX_W-1:0]      idx;
    logic signed [ANGLE_W-1:0] phase;
    logic signed [ANGLE_W-1:0] slope;
  } trk_corr_t;

  // LLR beat
  typedef struct packed {
    logic [TAG_W-1:0]             tag;
    logic                         hdr;
    logic [SYM_IDX_W-1:0]         sym;
    logic signed [TONE_NUM_W-1:0] tone;
    logic [STREAM_W-1:0]          stream;
  } llr_user_t;

  localparam int LLR_USER_W = $bits(llr_user_t);

  typedef struct packed {
    llr_user_t             user;
    logic                  last;
    logic [LLR_DATA_W-1:0] data;
  } llr_beat_t;

  // configuration held by oui_ctl
  typedef struct packed {
    logic               enable;
    logic               bw40;
    logic               gi_short;
    logic               smooth;
    logic [15:0]        det_thr;
    logic [7:0]         plateau_len;
    logic [FLOOR_W-1:0] sigma2_floor;
    logic [SCALE_W-1:0] llr_scale;
    logic [3:0]         restart_ratio;
    logic [15:0]        agc_settle;
    logic [7:0]         loop_gain;
  } cfg_t;

  // sync events to the sequencer
  typedef struct packed {
    logic [SMP_IDX_W-1:0]    p0;
    logic [31:0]             power;
    logic signed [NCO_W-1:0] coarse_freq;
    logic signed [NCO_W-1:0] fine_freq;
  } sync_info_t;

  // tone plan helpers, constant functions for tables and elaboration

  // number of used tones for a bandwidth
  function automatic int used_tones(bit bw40);
    return bw40 ? USED_40 : USED_20;
  endfunction

  // signed tone number of used tone index u, in ascending tone order
  function automatic int used_to_tone(bit bw40, int u);
    int half;
    half = used_tones(bw40) / 2;
    if (bw40) return (u < half) ? u - 58 : u - half + 2;
    return (u < half) ? u - 28 : u - half + 1;
  endfunction

  // FFT bin of signed tone number k
  function automatic int tone_to_bin(int k);
    return (k < 0) ? k + FFT_N : k;
  endfunction

  // pilot test on a signed tone number
  function automatic bit is_pilot(bit bw40, int k);
    int a;
    a = (k < 0) ? -k : k;
    if (bw40) return (a == 11) || (a == 25) || (a == 53);
    return (a == 7) || (a == 21);
  endfunction

  // bit n of the 127-bit PN sequence, x^7 + x^4 + 1 from the all-ones state
  function automatic bit pn_bit(int n);
    logic [6:0] s;
    bit b;
    s = 7'h7f;
    b = 1'b0;
    for (int i = 0; i <= (n % 127); i++) begin
      b = s[6] ^ s[3];
      s = {s[5:0], b};
    end
    return b;
  endfunction

  // orthogonal cover of the MIMO training, P[stream][symbol]
  function automatic int mtf_cover(int stream, int sym);
    logic [15:0] neg;
    neg = 16'b0001_1000_0100_0010;
    return neg[4*stream+sym] ? -1 : 1;
  endfunction

endpackage
