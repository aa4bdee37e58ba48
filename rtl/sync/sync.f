rtl/sync/oui_sync_pkg.sv
rtl/sync/oui_sync_ltf_pkg.sv
rtl/sync/oui_sync_in.sv
rtl/sync/oui_sync_acorr.sv
rtl/sync/oui_sync_tim.sv
rtl/sync/oui_sync_fcfo.sv
rtl/sync/oui_sync_seq.sv
rtl/sync/oui_sync.sv
