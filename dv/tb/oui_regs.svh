// Register map and configuration shadow

typedef class oui_model;

class oui_regs;

  // addresses
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] BUILD = 12'h008;
  localparam bit [11:0] CTRL = 12'h010;
  localparam bit [11:0] DET_THR = 12'h014;
  localparam bit [11:0] PLATEAU_LEN = 12'h018;
  localparam bit [11:0] RESTART_RATIO = 12'h01c;
  localparam bit [11:0] AGC_SETTLE = 12'h020;
  localparam bit [11:0] SIGMA2_FLOOR = 12'h024;
  localparam bit [11:0] LLR_SCALE = 12'h028;
  localparam bit [11:0] LOOP_GAIN = 12'h02c;
  localparam bit [11:0] STATUS = 12'h040;
  localparam bit [11:0] LAST_PKT = 12'h044;
  localparam bit [11:0] LAST_HDR = 12'h048;
  localparam bit [11:0] IRQ_STATUS = 12'h060;
  localparam bit [11:0] IRQ_ENABLE = 12'h064;
  localparam bit [11:0] DROP_CNT = 12'h070;
  localparam bit [11:0] DISCARD_CNT = 12'h074;
  localparam bit [11:0] CLIP_CNT = 12'h078;
  localparam bit [11:0] CNT_CLEAR = 12'h07c;

  localparam bit [31:0] ID_VALUE = 32'h4f55_5258;

  // IRQ_STATUS bits
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ABORT = 1;
  localparam int IRQ_FALSE_ALARM = 2;
  localparam int IRQ_OVERFLOW = 3;
  localparam int IRQ_HDR_DISCARD = 4;
  localparam int IRQ_SMP_ERR = 5;
  localparam int IRQ_LLR_OVF = 6;

  // Keep the fields in the order the model takes them.
  typedef enum int {
    F_ENABLE,
    F_BW40,
    F_GI_SHORT,
    F_SMOOTH,
    F_DET_THR,
    F_PLATEAU_LEN,
    F_SIGMA2_FLOOR,
    F_LLR_SCALE,
    F_RESTART_RATIO,
    F_AGC_SETTLE,
    F_LOOP_GAIN,
    F_COUNT
  } field_e;

  bit       [11:0] addr       [F_COUNT];
  int              lsb        [F_COUNT];
  int              width      [F_COUNT];
  int              reset_value[F_COUNT];
  int              value      [F_COUNT];

  oui_model        model;

  function new();
    set_field(F_ENABLE, CTRL, 0, 1, 1);
    set_field(F_BW40, CTRL, 1, 1, BW40_EN ? 1 : 0);
    set_field(F_GI_SHORT, CTRL, 2, 1, 1);
    set_field(F_SMOOTH, CTRL, 3, 1, 0);
    set_field(F_DET_THR, DET_THR, 0, 16, 'h1800);
    set_field(F_PLATEAU_LEN, PLATEAU_LEN, 0, 8, 32);
    set_field(F_SIGMA2_FLOOR, SIGMA2_FLOOR, 0, 16, 16);
    set_field(F_LLR_SCALE, LLR_SCALE, 0, 8, 32);
    set_field(F_RESTART_RATIO, RESTART_RATIO, 0, 4, 3);
    set_field(F_AGC_SETTLE, AGC_SETTLE, 0, 16, 64);
    set_field(F_LOOP_GAIN, LOOP_GAIN, 0, 8, 'h99);
    value = reset_value;
  endfunction

  function void set_field(field_e f, bit [11:0] address, int low, int bits, int reset);
    addr[f] = address;
    lsb[f] = low;
    width[f] = bits;
    reset_value[f] = reset;
  endfunction

  // build a word for one field
  function bit [31:0] word_with(field_e f, int new_value);
    bit [31:0] word;
    word = '0;
    for (int i = 0; i < F_COUNT; i++) begin
      int field_value;
      if (addr[i] != addr[f]) continue;
      field_value = (i == int'(f)) ? new_value : value[i];
      word |= (32'(field_value) & ((32'd1 << width[i]) - 1)) << lsb[i];
    end
    return word;
  endfunction

  // reset the shadow
  function void reset(longint cycle);
    value = reset_value;
    model.post_cfg(cycle, value);
  endfunction

  // track a completed write
  function void write_done(longint cycle, bit [11:0] address, bit [31:0] data, bit [3:0] strb,
                           bit slverr);
    bit hit;
    bit [31:0] keep;
    hit  = 0;

    // keep unstrobed bytes
    keep = '0;
    for (int b = 0; b < 4; b++) if (!strb[b]) keep[8*b+:8] = 8'hff;
    for (int i = 0; i < F_COUNT; i++) begin
      if (addr[i] != {address[11:2], 2'b00}) continue;
      data = (data & ~keep) | (word_with(field_e'(i), value[i]) & keep);
      break;
    end

    // update fields and model
    for (int i = 0; i < F_COUNT; i++) begin
      if (addr[i] != {address[11:2], 2'b00}) continue;
      value[i] = int'((data >> lsb[i]) & ((32'd1 << width[i]) - 1));
      hit = 1;
    end
    if (hit) begin
      if (slverr) oui_log::error($sformatf("APB write to %03h completed with pslverr", address));
      model.post_cfg(cycle, value);
    end
  endfunction

  function string describe();
    return $sformatf(
        "enable %0d bw40 %0d gi_short %0d smooth %0d det_thr %0h plateau %0d floor %0d scale %0d ratio %0d settle %0d loop %0h",
        value[F_ENABLE],
        value[F_BW40],
        value[F_GI_SHORT],
        value[F_SMOOTH],
        value[F_DET_THR],
        value[F_PLATEAU_LEN],
        value[F_SIGMA2_FLOOR],
        value[F_LLR_SCALE],
        value[F_RESTART_RATIO],
        value[F_AGC_SETTLE],
        value[F_LOOP_GAIN]
    );
  endfunction

endclass
