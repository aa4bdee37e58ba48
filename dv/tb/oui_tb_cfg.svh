// Test knobs

class oui_tb_cfg;

  string       test             = "";
  int          seed             = 1;

  // stimulus
  bp_profile_e bp               = BP_NONE;
  int          strobe_extra_max = 0;
  int          early_every      = 0;
  int          noise_x100       = -5500;
  bit          auto_cfg         = 1;

  // end of test
  longint      watchdog         = 0;
  int          drain_cycles     = 4000;

  // checks
  bit          allow_drop       = 0;
  int          expect_complete  = -1;  // -1 every planned packet, -2 no check
  bit          expect_drop      = 0;
  bit          check_latency    = 1;
  bit          chk_sync         = 1;
  bit          chk_tone         = 1;
  bit          chk_corr         = 1;
  bit          chk_misc         = 1;

  // apply the plusargs
  function void load_plusargs();
    string text;
    int value;

    // pick the test and seed
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));

    // set the stimulus knobs
    if ($value$plusargs("bp=%s", text)) begin
      case (text)
        "none":   bp = BP_NONE;
        "light":  bp = BP_LIGHT;
        "buffer": bp = BP_BUFFER;
        "heavy":  bp = BP_HEAVY;
        default:  oui_log::error($sformatf("unknown +bp=%s", text));
      endcase
    end
    if ($value$plusargs("strobe_extra=%d", value)) strobe_extra_max = value;
    if ($value$plusargs("noise=%d", value)) noise_x100 = value;
    if ($value$plusargs("early_every=%d", value)) early_every = value;
    if ($value$plusargs("watchdog=%d", value)) watchdog = value;
    if ($value$plusargs("verbose=%d", value)) oui_log::verbose = value;

    // turn checkpoints off
    if ($test$plusargs("no_chk_sync")) chk_sync = 0;
    if ($test$plusargs("no_chk_tone")) chk_tone = 0;
    if ($test$plusargs("no_chk_corr")) chk_corr = 0;
    if ($test$plusargs("no_chk_misc")) chk_misc = 0;
  endfunction

  // read a test plusarg
  function int arg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function string bp_name();
    case (bp)
      BP_NONE:   return "none";
      BP_LIGHT:  return "light";
      BP_BUFFER: return "buffer";
      default:   return "heavy";
    endcase
  endfunction

endclass
