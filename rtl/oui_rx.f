rtl/oui_pkg.sv
-f rtl/lib/lib.f
-f rtl/sync/sync.f
-f rtl/cfo/cfo.f
-f rtl/fft/fft.f
-f rtl/chest/chest.f
-f rtl/sqrd/sqrd.f
-f rtl/trk/trk.f
-f rtl/det/det.f
-f rtl/ctl/ctl.f
rtl/oui_rx.sv
