// Cycle watchdog

class oui_watchdog;

  longint limit = 0;
  bit     fired = 0;

  function void tick(longint now);
    if (limit > 0 && now >= limit && !fired) begin
      fired = 1;
      oui_log::error($sformatf("watchdog: test still running at cycle %0d", now));
    end
  endfunction

endclass
