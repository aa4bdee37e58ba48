rtl/trk/oui_trk_pkg.sv
rtl/trk/oui_trk_corr.sv
rtl/trk/oui_trk_angle.sv
rtl/trk/oui_trk_fit.sv
rtl/trk/oui_trk_loop.sv
rtl/trk/oui_trk.sv
