// Testbench classes

package oui_tb_pkg;

  import oui_pkg::*;
  import oui_dpi_pkg::*;

  typedef enum int {
    BP_NONE,
    BP_LIGHT,
    BP_BUFFER,
    BP_HEAVY
  } bp_profile_e;

  typedef enum int {
    HDR_AFTER,
    HDR_DEADLINE,
    HDR_LATE,
    HDR_STROBE,
    HDR_NEVER
  } hdr_timing_e;

  `include "oui_log.svh"
  `include "oui_tb_cfg.svh"
  `include "oui_llr_beat.svh"
  `include "oui_recorder.svh"
  `include "oui_pkt_item.svh"
  `include "oui_timeline.svh"
  `include "oui_regs.svh"
  `include "oui_scoreboard.svh"
  `include "oui_latency_monitor.svh"
  `include "oui_checkpoint.svh"
  `include "oui_hdr_agent.svh"
  `include "oui_model.svh"
  `include "oui_smp_driver.svh"
  `include "oui_llr_monitor.svh"
  `include "oui_apb_driver.svh"
  `include "oui_watchdog.svh"
  `include "oui_coverage.svh"
  `include "oui_env.svh"
  `include "oui_test.svh"

endpackage
