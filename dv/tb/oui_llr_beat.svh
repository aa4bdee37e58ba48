// LLR beat

typedef struct {
  bit [LLR_DATA_W-1:0] data;
  bit [LLR_USER_W-1:0] user;
  bit                  last;
  longint              cycle;
} llr_beat_s;

// split and build block keys
function automatic int beat_key(bit [LLR_USER_W-1:0] user);
  return int'(user[LLR_USER_W-1:TONE_NUM_W+STREAM_W]);
endfunction

function automatic int key_tag(int key);
  return (key >> (SYM_IDX_W + 1)) & ((1 << TAG_W) - 1);
endfunction

function automatic int key_hdr(int key);
  return (key >> SYM_IDX_W) & 1;
endfunction

function automatic int key_sym(int key);
  return key & ((1 << SYM_IDX_W) - 1);
endfunction

function automatic int make_key(int tag, int hdr, int sym);
  return (tag << (SYM_IDX_W + 1)) | (hdr << SYM_IDX_W) | sym;
endfunction

function automatic int user_tone(bit [LLR_USER_W-1:0] user);
  logic signed [TONE_NUM_W-1:0] tone;
  tone = user[TONE_NUM_W+STREAM_W-1:STREAM_W];
  return int'(tone);
endfunction

function automatic int user_stream(bit [LLR_USER_W-1:0] user);
  return int'(user[STREAM_W-1:0]);
endfunction

function automatic string key_name(int key);
  return $sformatf("tag %0d %0s symbol %0d", key_tag(key), key_hdr(key) ? "header" : "data",
                   key_sym(key));
endfunction

function automatic string beat_text(llr_beat_s beat);
  string text;
  text = $sformatf("tdata %09h (", beat.data);
  for (int i = 0; i < LLR_PER_BEAT; i++) begin
    logic signed [LLR_W-1:0] llr;
    llr  = beat.data[LLR_W*i+:LLR_W];
    text = {text, $sformatf("%0d%0s", llr, (i < LLR_PER_BEAT - 1) ? " " : "")};
  end
  return {text, $sformatf(") tuser %07h tlast %0d", beat.user, beat.last)};
endfunction
