// Detector types and constants

package oui_det_pkg;

  import oui_pkg::*;

  // row of Q1^H y
  localparam int Y_W = TONE_W;
  localparam int Q_FRAC = 14;
  localparam int CMUL_W = TONE_W + Q_W + 1;
  localparam int PAIR_W = CMUL_W + 1;
  localparam int SUM_W = CMUL_W + 2;
  localparam int Z_W = 18;

  // alignment and rotation
  localparam int DIFF_W = EXP_W + 1;
  localparam int ZA_W = 20;
  localparam int SC_W = 16;
  localparam int SC_FRAC = 15;
  localparam int ROT_W = ZA_W + SC_W + 1;
  localparam int V_W = 21;
  localparam int SLOPE_PROD_W = ANGLE_W + TONE_NUM_W;

  // LLR arithmetic
  localparam int AQ_W = 16;
  localparam int AQ_FRAC = 15;
  localparam int MAG_W = V_W;
  localparam int D_W = R_W;
  localparam int LEVEL_W = D_W + 5;
  localparam int G_W = 24;
  localparam int C_W = SNR_W;
  localparam int P_W = G_W + C_W + 1;
  localparam int L_W = 18;
  localparam int L_FRAC = 6;
  localparam int J_W = 7;
  localparam int J_MIN = -P_W;
  localparam int J_MAX = L_W - 1;
  localparam int SCALED_W = L_W + SCALE_W + 1;
  localparam int SCALE_SHIFT = 5 + L_FRAC;
  localparam int LLR_MAX = 31;
  localparam int BITS_PER_AXIS = 3;

  // error energy
  localparam int ERR_SHIFT = 4;
  localparam int ERR_W = 16;
  localparam int ERR_SQ_W = 2 * ERR_W;
  localparam int ERR_ACC_W = 40;
  localparam int ERR_OUT_W = 32;

  // correction queue
  localparam int CORR_DEPTH = 4;
  localparam int CORR_PTR_W = 2;
  localparam int CORR_CNT_W = 3;

  // stream slots of the output reorder
  localparam int SLOT_W = (MAX_STREAMS > 2) ? 2 : 1;

  // pipeline latencies in cycles, counted from the read cycle
  localparam int RD_LAT = 2;
  localparam int ROW_LAT = 6;
  localparam int ROT_LAT = 6;
  localparam int SIC_STAGE_LAT = 4;
  localparam int SIC_LAT = MAX_STREAMS * SIC_STAGE_LAT;
  localparam int AXIS_LAT = 3;
  localparam int WEIGHT_LAT = 7;
  localparam int E_W = LEVEL_W + 1;
  localparam int COEF_W = R_W;
  localparam int COEF_PROD_W = R_W + AQ_W + 1;
  localparam int TERM_W = COEF_W + 4;
  localparam int CANCEL_W = V_W + 3;
  localparam int PHASE_LAT = 6;
  localparam int Z_AT = RD_LAT + ROW_LAT;
  localparam int V_AT = Z_AT + ROT_LAT;
  localparam int VC_AT = V_AT + SIC_LAT;
  localparam int G_AT = VC_AT + AXIS_LAT;
  localparam int LLR_AT = G_AT + WEIGHT_LAT;
  localparam int SC_AT = Z_AT + 2;
  localparam int PHASE_IN_AT = SC_AT - PHASE_LAT;

  typedef logic [USED_40-1:0] used_mask_t;

  // multiples of the half spacing d used by the axis functions
  typedef struct packed {
    logic [LEVEL_W-1:0] d1;
    logic [LEVEL_W-1:0] d2;
    logic [LEVEL_W-1:0] d3;
    logic [LEVEL_W-1:0] d4;
    logic [LEVEL_W-1:0] d5;
    logic [LEVEL_W-1:0] d6;
    logic [LEVEL_W-1:0] d7;
    logic [LEVEL_W-1:0] d10;
    logic [LEVEL_W-1:0] d12;
  } det_levels_t;

  // used tones that carry pilots, by used tone index
  function automatic used_mask_t make_pilot_mask(bit bw40);
    used_mask_t mask;
    mask = '0;
    for (int u = 0; u < used_tones(bw40); u++) mask[u] = is_pilot(bw40, used_to_tone(bw40, u));
    return mask;
  endfunction

  localparam used_mask_t PILOT_MASK_40 = make_pilot_mask(1'b1);
  localparam used_mask_t PILOT_MASK_20 = make_pilot_mask(1'b0);

  // level scale round(2^15 A) of a modulation
  function automatic logic [AQ_W-1:0] level_scale(mod_e modu);
    case (modu)
      MOD_BPSK:  return AQ_W'(32768);
      MOD_QPSK:  return AQ_W'(23170);
      MOD_QAM16: return AQ_W'(10362);
      default:   return AQ_W'(5056);
    endcase
  endfunction

  // per-row control that travels down the pipeline
  typedef struct packed {
    logic [STREAM_W-1:0]          row;
    logic signed [TONE_NUM_W-1:0] tone;
    logic                         lead;
    logic                         first;
    logic                         last;
  } det_meta_t;

  // cancellation coefficient A r(l, j) of a row for the layer j above it
  typedef struct packed {
    logic signed [COEF_W-1:0] re;
    logic signed [COEF_W-1:0] im;
  } det_coef_t;

  // coefficients of layers 1 and up, because no row lies below layer 0
  typedef det_coef_t [MAX_STREAMS-1:1] det_coefs_t;

  // r_off index of the pair (i, j), i < j
  function automatic int pair_index(int i, int j);
    return i * (2 * MAX_STREAMS - i - 1) / 2 + j - i - 1;
  endfunction

  // symbol fields held from the start to the next start
  typedef struct packed {
    logic [TAG_W-1:0]          tag;
    logic                      hdr;
    logic [SYM_IDX_W-1:0]      idx;
    mod_e                      modu;
    logic [NSS_W-1:0]          nss_m1;
    logic                      bw40;
    logic                      qr_bank;
    logic [SCALE_W-1:0]        llr_scale;
    logic signed [DIFF_W-1:0]  expo_diff;
    logic signed [J_W-1:0]     weight_shift;
    logic signed [ANGLE_W-1:0] phase;
    logic signed [ANGLE_W-1:0] slope;
  } det_sym_t;

endpackage
