// Sorted QR types

package oui_sqrd_pkg;

  import oui_pkg::*;

  // reciprocal square root
  localparam int RS_X_W = 44;
  localparam int RS_Y_W = 16;
  localparam int RS_M_W = 16;
  localparam int RS_J_W = 5;
  localparam int RS_LAT = 17;
  localparam int SEED_IDX_W = 6;
  localparam int SEED_FIRST = 16;

  // noise terms
  localparam int SIGMA_W = 20;
  localparam int INV_E_W = 6;
  localparam int SIGMA2_W = 32;

  // read pacing of a pass, one stream and sorted
  localparam int READ_GAP = 4;
  localparam int GRID = 8;

  // sorted QR entries and results
  localparam int ROWS = 8;
  localparam int ROW_IDX_W = 3;
  localparam int V_W = 20;
  localparam int NRM_W = 44;
  localparam int P_W = 44;
  localparam int RV_W = 23;
  localparam int G_W = 18;
  localparam int SLOT_W = STREAM_W;

  typedef struct packed {
    logic signed [V_W-1:0] re;
    logic signed [V_W-1:0] im;
  } v_t;

  typedef v_t [MAX_STREAMS-1:0] row_t;

  typedef struct packed {
    logic signed [RV_W-1:0] re;
    logic signed [RV_W-1:0] im;
  } rv_t;

  // tone metadata of a pass
  typedef struct packed {
    logic                  bank;
    logic                  last;
    logic [USED_IDX_W-1:0] tone;
  } meta_t;

  // what travels with a tone from step to step
  typedef struct packed {
    meta_t            meta;
    logic [NSS_W-1:0] nss_m1;
  } tone_side_t;

  // Each column position carries a column_t and, above it, the rv entries of the steps before,
  // the entry of step l at l * $bits(rv_t) above the column_t.
  typedef struct packed {
    logic [NRM_W-1:0]  norm;
    logic              done;
    logic [SLOT_W-1:0] stream;
  } column_t;

  // size the side data that enters column step k
  function automatic int column_w(int k);
    return $bits(column_t) + k * $bits(rv_t);
  endfunction

  function automatic int side_w(int k);
    return $bits(tone_side_t) + (MAX_STREAMS - k) * column_w(k);
  endfunction

  // correlations P of a tone with its pivot, re and im
  typedef logic signed [P_W-1:0] p_t;

  // one layer of the QR store
  typedef struct packed {
    q_t [NUM_ANT-1:0]     q;
    logic [R_W-1:0]       r_diag;
    logic [R_W-1:0]       r_gain;
    logic [SNR_W-1:0]     snr;
    logic [STREAM_W-1:0]  order;
    r_t [MAX_STREAMS-1:0] r_col;
  } layer_t;

  // Find the seed of 1/sqrt at the middle of interval i, round(131072 / sqrt(i + 0.5)),
  // exactly as the largest n with (2n - 1)^2 (2i + 1) <= 2^37.
  function automatic logic [RS_Y_W-1:0] seed_value(int i);
    longint low;
    longint high;
    longint middle;
    low  = 1;
    high = 65536;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      if ((2 * middle - 1) * (2 * middle - 1) * (2 * longint'(i) + 1) <= (longint'(1) << 37))
        low = middle;
      else high = middle;
    end
    return RS_Y_W'(low);
  endfunction

  // fill the seed table
  function automatic logic [(1<<SEED_IDX_W)-1:0][RS_Y_W-1:0] seed_table();
    logic [(1<<SEED_IDX_W)-1:0][RS_Y_W-1:0] table_out;
    for (int i = 0; i < (1 << SEED_IDX_W); i++) begin
      table_out[i] = (i < SEED_FIRST) ? '0 : seed_value(i);
    end
    return table_out;
  endfunction

  localparam logic [(1<<SEED_IDX_W)-1:0][RS_Y_W-1:0] SEED = seed_table();

  // Pick the position that is not done with the smallest norm, the lowest position on a tie, and
  // position 0 when every position is done. All pairs are compared at once.
  function automatic logic [SLOT_W-1:0] pick_pivot(logic [MAX_STREAMS-1:0][NRM_W-1:0] norm,
                                                   logic [MAX_STREAMS-1:0] done);
    logic [MAX_STREAMS-1:0] best;
    logic [SLOT_W-1:0] pick;
    for (int s = 0; s < MAX_STREAMS; s++) begin
      best[s] = !done[s];
      for (int t = 0; t < MAX_STREAMS; t++) begin
        if (t < s && !done[t] && norm[t] <= norm[s]) best[s] = 1'b0;
        if (t > s && !done[t] && norm[t] < norm[s]) best[s] = 1'b0;
      end
    end
    pick = '0;
    for (int s = MAX_STREAMS - 1; s >= 0; s--) begin
      if (best[s]) pick = SLOT_W'(s);
    end
    return pick;
  endfunction

endpackage
